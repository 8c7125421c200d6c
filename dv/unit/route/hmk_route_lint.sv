// =============================================================================
// hmk_route_lint.sv
// Lint and elaboration top for the route units
// =============================================================================

module hmk_route_lint
  import hmk_pkg::*;
(
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    input  cfg_t                                                        cfg_value,
    input  logic          [ NUM_PORTS-1:0]                              port_live,
    input  logic          [ NUM_PORTS-1:0]                              port_dead,
    input  logic          [ NUM_PORTS-1:0]                              vc0_closing,
    input  logic          [ NUM_PORTS-1:0][ESTIMATE_W-1:0]              estimate,
    input  logic          [ NUM_PORTS-1:0][    HINT_W-1:0]              hint,
    input  logic          [ NUM_PORTS-1:0][   NUM_VCS-1:0]              front_valid,
    input  flit_word_t    [ NUM_PORTS-1:0][   NUM_VCS-1:0]              front_word,
    input  logic          [ NUM_PORTS-1:0][   NUM_VCS-1:0]              front_abort,
    input  logic          [ NUM_PORTS-1:0]                              pop,
    input  logic          [ NUM_PORTS-1:0][      VC_W-1:0]              pop_vc,
    input  logic          [ NUM_PORTS-1:0][   NUM_VCS-1:0]              ack,
    input  logic                                                        access_req,
    input  logic          [           1:0]                              access_cmd,
    input  logic          [    DEST_W-1:0]                              access_row,
    input  logic                                                        access_epoch,
    input  route_entry_t                                                access_wdata,
    output logic          [ NUM_PORTS-1:0]                              discard,
    output logic          [ NUM_PORTS-1:0][      VC_W-1:0]              discard_vc,
    output logic          [ NUM_PORTS-1:0][   NUM_VCS-1:0]              route_valid,
    output logic          [ NUM_PORTS-1:0][   NUM_VCS-1:0][ PORT_W-1:0] route_port,
    output logic          [ NUM_PORTS-1:0][   NUM_VCS-1:0][NUM_VCS-1:0] route_mask,
    output rewrite_t      [ NUM_PORTS-1:0][   NUM_VCS-1:0]              route_rewrite,
    output logic          [ NUM_PORTS-1:0][   NUM_VCS-1:0]              hold,
    output route_events_t [ NUM_PORTS-1:0]                              route_events,
    output table_events_t [NUM_GROUPS-1:0]                              table_events,
    output logic          [NUM_GROUPS-1:0]                              table_upset,
    output logic          [ NUM_PORTS-1:0]                              route_upset,
    output logic          [NUM_GROUPS-1:0]                              access_busy,
    output logic          [NUM_GROUPS-1:0]                              access_done,
    output route_entry_t  [NUM_GROUPS-1:0]                              access_rdata,
    output logic          [NUM_GROUPS-1:0]                              access_corrected,
    output logic          [NUM_GROUPS-1:0]                              access_uncorrectable,
    output logic          [NUM_GROUPS-1:0]                              clone_active,
    output cfg_t                                                        cfg_echo,
    output logic          [ NUM_PORTS-1:0][   NUM_VCS-1:0]              next_echo,
    output logic          [ NUM_PORTS-1:0][   NUM_VCS-1:0][INDEX_W-1:0] index_echo,
    output logic          [ NUM_PORTS-1:0][   NUM_VCS-1:0]              timeout_echo
);

  hmk_cfg_if cfg_bus ();
  hmk_front_if front[NUM_PORTS] ();
  hmk_flit_if arrival[NUM_PORTS] ();
  hmk_lookup_if lookup[NUM_PORTS] ();
  hmk_route_if route[NUM_PORTS] ();
  hmk_timeout_if timeout[NUM_PORTS] ();
  hmk_table_access_if access[NUM_GROUPS] ();

  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] order;
  logic [NUM_PORTS-1:0][COST_W-1:0]    cost;

  assign cfg_bus.cfg         = cfg_value;
  assign cfg_bus.port_live   = port_live;
  assign cfg_bus.port_dead   = port_dead;
  assign cfg_bus.vc0_closing = vc0_closing;
  assign cfg_bus.vc0_inflow_hold = '0;
  assign cfg_echo            = cfg_bus.cfg;

  hmk_costorder u_costorder (
      .clk     (clk),
      .rst_n   (rst_n),
      .estimate(estimate),
      .hint    (hint),
      .cfg     (cfg_bus),
      .order   (order),
      .cost    (cost)
  );

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    route_access_driver u_driver (
        .access(access[g]),
        .req   (access_req),
        .cmd   (access_cmd),
        .row   (access_row),
        .epoch (access_epoch),
        .wdata (access_wdata)
    );

    assign access_busy[g]          = access[g].busy;
    assign access_done[g]          = access[g].done;
    assign access_rdata[g]         = access[g].rdata;
    assign access_corrected[g]     = access[g].rdata_corrected;
    assign access_uncorrectable[g] = access[g].rdata_uncorrectable;
    assign clone_active[g]         = access[g].clone_active;

    hmk_table #(
        .GROUP(g)
    ) u_table (
        .clk            (clk),
        .rst_n          (rst_n),
        .lookup         (lookup[g*GROUP_SIZE+:GROUP_SIZE]),
        .access         (access[g]),
        .cfg            (cfg_bus),
        .events         (table_events[g]),
        .upset_corrected(table_upset[g])
    );
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign front[p].valid      = front_valid[p];
    assign front[p].next_valid = front_valid[p];
    assign next_echo[p]        = front[p].next_valid;
    assign front[p].word       = front_word[p];
    assign front[p].index      = '0;
    assign index_echo[p]       = front[p].index;
    assign front[p].empty      = '0;
    assign arrival[p].unchecked = 1'b0;
    assign arrival[p].valid    = 1'b0;
    assign arrival[p].vc       = '0;
    assign arrival[p].flit     = '0;
    assign front[p].abort      = front_abort[p];
    assign front[p].pop        = pop[p];
    assign front[p].pop_vc     = pop_vc[p];
    assign discard[p]          = front[p].discard;
    assign discard_vc[p]       = front[p].discard_vc;
    assign route[p].ack        = ack[p];
    assign route_valid[p]      = route[p].valid;
    assign route_port[p]       = route[p].port;
    assign route_mask[p]       = route[p].vc_mask;
    assign route_rewrite[p]    = route[p].rewrite;
    assign hold[p]             = timeout[p].hold;
    assign timeout[p].busy     = front_valid[p];
    assign timeout[p].forward  = front_abort[p];
    assign timeout[p].truncate = '0;
    assign timeout_echo[p]     = timeout[p].busy | timeout[p].forward | timeout[p].truncate;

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
        .cfg            (cfg_bus),
        .order          (order),
        .cost           (cost),
        .events         (route_events[p]),
        .upset_corrected(route_upset[p])
    );
  end

endmodule
