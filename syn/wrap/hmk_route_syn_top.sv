// =============================================================================
// hmk_route_syn_top.sv
// Flat-port synthesis top for one route group
// =============================================================================

module hmk_route_syn_top
  import hmk_pkg::*;
(
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    input  logic          [GROUP_SIZE-1:0][   NUM_VCS-1:0]              front_valid,
    input  flit_word_t    [GROUP_SIZE-1:0][   NUM_VCS-1:0]              front_word,
    input  logic          [GROUP_SIZE-1:0][   NUM_VCS-1:0]              front_abort,
    input  logic          [GROUP_SIZE-1:0][   NUM_VCS-1:0]              front_empty,
    input  logic          [GROUP_SIZE-1:0]                              front_pop,
    input  logic          [GROUP_SIZE-1:0][      VC_W-1:0]              front_pop_vc,
    output logic          [GROUP_SIZE-1:0]                              front_discard,
    output logic          [GROUP_SIZE-1:0][      VC_W-1:0]              front_discard_vc,
    input  logic          [GROUP_SIZE-1:0]                              arrival_unchecked,
    input  logic          [GROUP_SIZE-1:0][      VC_W-1:0]              arrival_vc,
    input  flit_t         [GROUP_SIZE-1:0]                              arrival_flit,
    output logic          [GROUP_SIZE-1:0][   NUM_VCS-1:0]              route_valid,
    output logic          [GROUP_SIZE-1:0][   NUM_VCS-1:0][ PORT_W-1:0] route_port,
    output logic          [GROUP_SIZE-1:0][   NUM_VCS-1:0][NUM_VCS-1:0] route_vc_mask,
    output rewrite_t      [GROUP_SIZE-1:0][   NUM_VCS-1:0]              route_rewrite,
    input  logic          [GROUP_SIZE-1:0][   NUM_VCS-1:0]              route_ack,
    output logic          [GROUP_SIZE-1:0][   NUM_VCS-1:0]              timeout_hold,
    output route_events_t [GROUP_SIZE-1:0]                              route_events,
    input  logic                                                        access_req,
    input  logic          [           1:0]                              access_cmd,
    input  logic          [    DEST_W-1:0]                              access_row,
    input  logic                                                        access_epoch,
    input  route_entry_t                                                access_wdata,
    output logic                                                        access_busy,
    output logic                                                        access_done,
    output route_entry_t                                                access_rdata,
    output logic                                                        access_rdata_corrected,
    output logic                                                        access_rdata_uncorrectable,
    output logic                                                        access_clone_active,
    output table_events_t                                               table_events,
    input  logic          [ NUM_PORTS-1:0][ESTIMATE_W-1:0]              estimate,
    input  logic          [ NUM_PORTS-1:0][    HINT_W-1:0]              hint,
    input  cfg_t                                                        cfg_cfg,
    input  logic          [ NUM_PORTS-1:0]                              cfg_port_live,
    input  logic          [ NUM_PORTS-1:0]                              cfg_vc0_closing,
    output logic          [GROUP_SIZE-1:0]                              route_upset,
    output logic                                                        table_upset
);

  hmk_front_if front[GROUP_SIZE] ();
  hmk_flit_if arrival[GROUP_SIZE] ();
  hmk_lookup_if lookup[GROUP_SIZE] ();
  hmk_route_if route[GROUP_SIZE] ();
  hmk_timeout_if timeout[GROUP_SIZE] ();
  hmk_table_access_if access ();
  hmk_cfg_if cfg ();

  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] order;
  logic [NUM_PORTS-1:0][   COST_W-1:0] cost;

  assign cfg.cfg                    = cfg_cfg;
  assign cfg.port_live              = cfg_port_live;
  assign cfg.vc0_closing            = cfg_vc0_closing;

  // Table access
  assign access.req                 = access_req;
  assign access.row                 = access_row;
  assign access.epoch               = access_epoch;
  assign access.wdata               = access_wdata;
  assign access_busy                = access.busy;
  assign access_done                = access.done;
  assign access_rdata               = access.rdata;
  assign access_rdata_corrected     = access.rdata_corrected;
  assign access_rdata_uncorrectable = access.rdata_uncorrectable;
  assign access_clone_active        = access.clone_active;

  // The command enum is declared inside the interface, so the flat code is
  // decoded onto its literals instead of cast.
  always_comb begin
    case (access_cmd)
      2'd0:    access.cmd = access.TABLE_READ;
      2'd1:    access.cmd = access.TABLE_WRITE;
      default: access.cmd = access.TABLE_CLONE;
    endcase
  end

  hmk_costorder u_costorder (
      .clk     (clk),
      .rst_n   (rst_n),
      .estimate(estimate),
      .hint    (hint),
      .cfg     (cfg),
      .order   (order),
      .cost    (cost)
  );

  hmk_table #(
      .GROUP(0)
  ) u_table (
      .clk            (clk),
      .rst_n          (rst_n),
      .lookup         (lookup),
      .access         (access),
      .cfg            (cfg),
      .events         (table_events),
      .upset_corrected(table_upset)
  );

  for (genvar p = 0; p < GROUP_SIZE; p++) begin : g_port

    // Port signals
    assign front[p].valid       = front_valid[p];
    assign front[p].word        = front_word[p];
    assign front[p].abort       = front_abort[p];
    assign front[p].empty       = front_empty[p];
    assign front[p].pop         = front_pop[p];
    assign front[p].pop_vc      = front_pop_vc[p];
    assign front_discard[p]     = front[p].discard;
    assign front_discard_vc[p]  = front[p].discard_vc;
    assign route_valid[p]       = route[p].valid;
    assign route_port[p]        = route[p].port;
    assign route_vc_mask[p]     = route[p].vc_mask;
    assign route_rewrite[p]     = route[p].rewrite;
    assign route[p].ack         = route_ack[p];
    assign timeout_hold[p]      = timeout[p].hold;
    assign arrival[p].valid     = 1'b0;
    assign arrival[p].unchecked = arrival_unchecked[p];
    assign arrival[p].vc        = arrival_vc[p];
    assign arrival[p].flit      = arrival_flit[p];

    // Route unit
    hmk_route #(
        .PORT(p)
    ) u_route (
        .clk            (clk),
        .rst_n          (rst_n),
        .front          (front[p]),
        .arrival        (arrival[p]),
        .lookup         (lookup[p]),
        .route          (route[p]),
        .timeout        (timeout[p]),
        .cfg            (cfg),
        .order          (order),
        .cost           (cost),
        .events         (route_events[p]),
        .upset_corrected(route_upset[p])
    );

  end

endmodule
