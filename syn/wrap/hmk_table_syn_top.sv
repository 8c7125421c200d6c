// =============================================================================
// hmk_table_syn_top.sv
// Flat-port synthesis top for one route table copy
// =============================================================================

module hmk_table_syn_top
  import hmk_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic           [GROUP_SIZE-1:0]             lookup_req,
    input  logic           [GROUP_SIZE-1:0][DEST_W-1:0] lookup_dest,
    input  logic           [GROUP_SIZE-1:0]             lookup_epoch,
    input  logic           [GROUP_SIZE-1:0][  VC_W-1:0] lookup_vc,
    output logic           [GROUP_SIZE-1:0]             lookup_gnt,
    output logic           [GROUP_SIZE-1:0]             lookup_rsp_valid,
    output logic           [GROUP_SIZE-1:0]             lookup_rsp_cancel,
    output logic           [GROUP_SIZE-1:0][  VC_W-1:0] lookup_rsp_vc,
    output lookup_status_e [GROUP_SIZE-1:0]             lookup_rsp_status,
    output route_entry_t   [GROUP_SIZE-1:0]             lookup_rsp_entry,
    input  logic                                        access_req,
    input  logic           [           1:0]             access_cmd,
    input  logic           [    DEST_W-1:0]             access_row,
    input  logic                                        access_epoch,
    input  route_entry_t                                access_wdata,
    output logic                                        access_busy,
    output logic                                        access_done,
    output route_entry_t                                access_rdata,
    output logic                                        access_rdata_corrected,
    output logic                                        access_rdata_uncorrectable,
    output logic                                        access_clone_active,
    input  cfg_t                                        cfg_cfg,
    input  logic           [ NUM_PORTS-1:0]             cfg_port_live,
    input  logic           [ NUM_PORTS-1:0]             cfg_port_dead,
    input  logic           [ NUM_PORTS-1:0]             cfg_vc0_closing,
    input  logic           [ NUM_PORTS-1:0]             cfg_vc0_inflow_hold,
    output table_events_t                               events,
    output logic                                        upset_corrected
);

  hmk_lookup_if lookup[GROUP_SIZE] ();
  hmk_table_access_if access ();
  hmk_cfg_if cfg ();

  // Route units of group 0
  for (genvar p = 0; p < GROUP_SIZE; p++) begin : g_port
    assign lookup[p].req        = lookup_req[p];
    assign lookup[p].dest       = lookup_dest[p];
    assign lookup[p].epoch      = lookup_epoch[p];
    assign lookup[p].vc         = lookup_vc[p];
    assign lookup_gnt[p]        = lookup[p].gnt;
    assign lookup_rsp_valid[p]  = lookup[p].rsp_valid;
    assign lookup_rsp_cancel[p] = lookup[p].rsp_cancel;
    assign lookup_rsp_vc[p]     = lookup[p].rsp_vc;
    assign lookup_rsp_status[p] = lookup[p].rsp_status;
    assign lookup_rsp_entry[p]  = lookup[p].rsp_entry;
  end

  // Management access. The command type is declared inside the interface
  // and cannot be named here for a cast, so the code is written through a
  // part-select.
  assign access.req                 = access_req;
  assign access.cmd[1:0]            = access_cmd;
  assign access.row                 = access_row;
  assign access.epoch               = access_epoch;
  assign access.wdata               = access_wdata;
  assign access_busy                = access.busy;
  assign access_done                = access.done;
  assign access_rdata               = access.rdata;
  assign access_rdata_corrected     = access.rdata_corrected;
  assign access_rdata_uncorrectable = access.rdata_uncorrectable;
  assign access_clone_active        = access.clone_active;

  // Configuration
  assign cfg.cfg                    = cfg_cfg;
  assign cfg.port_live              = cfg_port_live;
  assign cfg.port_dead              = cfg_port_dead;
  assign cfg.vc0_closing            = cfg_vc0_closing;
  assign cfg.vc0_inflow_hold        = cfg_vc0_inflow_hold;

  hmk_table #(
      .GROUP(0)
  ) u_table (
      .clk            (clk),
      .rst_n          (rst_n),
      .lookup         (lookup),
      .access         (access),
      .cfg            (cfg),
      .events         (events),
      .upset_corrected(upset_corrected)
  );

endmodule
