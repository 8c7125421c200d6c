// =============================================================================
// hmk_switch_lint_large.sv
// Lint top for switch units reused by the large build
// =============================================================================

module hmk_switch_lint_large
  import hmk_pkg::*;
#(
    localparam int unsigned SUB_W       = $clog2(GROUP_SIZE),
    localparam int unsigned SUB_REQ     = GROUP_SIZE * NUM_VCS,
    localparam int unsigned REQUESTERS  = NUM_PORTS * NUM_VCS,
    localparam int unsigned REQUESTER_W = $clog2(REQUESTERS)
) (
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    // Subswitch allocator and crossbar
    input  logic         [GROUP_SIZE-1:0][    NUM_VCS-1:0]              front_valid,
    input  flit_word_t   [GROUP_SIZE-1:0][    NUM_VCS-1:0]              front_word,
    input  logic         [GROUP_SIZE-1:0][    NUM_VCS-1:0][INDEX_W-1:0] front_index,
    input  logic         [GROUP_SIZE-1:0][    NUM_VCS-1:0]              front_abort,
    input  logic         [GROUP_SIZE-1:0][    NUM_VCS-1:0]              escape_hold,
    input  logic         [GROUP_SIZE-1:0][    NUM_VCS-1:0]              route_valid,
    input  logic         [GROUP_SIZE-1:0][    NUM_VCS-1:0][  SUB_W-1:0] route_port,
    input  rewrite_t     [GROUP_SIZE-1:0][    NUM_VCS-1:0]              route_rewrite,
    input  logic         [   SUB_REQ-1:0]                               va_eligible,
    input  logic         [   SUB_REQ-1:0]                               va_grant,
    input  logic         [   SUB_REQ-1:0][       VC_W-1:0]              va_grant_vc,
    input  logic         [GROUP_SIZE-1:0][    NUM_VCS-1:0]              sub_available,
    input  logic         [GROUP_SIZE-1:0]                               sub_dead,
    output logic         [   SUB_REQ-1:0]                               allocated,
    output logic         [   SUB_REQ-1:0][      SUB_W-1:0]              allocated_port,
    output logic         [   SUB_REQ-1:0][       VC_W-1:0]              allocated_vc,
    output logic         [GROUP_SIZE-1:0]                               pop,
    output logic         [GROUP_SIZE-1:0][       VC_W-1:0]              pop_vc,
    output logic         [GROUP_SIZE-1:0]                               sub_spend,
    output logic         [GROUP_SIZE-1:0]                               sub_release,
    output logic         [GROUP_SIZE-1:0][       VC_W-1:0]              sub_grant_vc,
    output logic         [GROUP_SIZE-1:0]                               sub_valid,
    output xbar_word_t   [GROUP_SIZE-1:0]                               sub_word,
    // VC allocator of one output
    input  logic         [REQUESTERS-1:0]                               request,
    input  logic         [REQUESTERS-1:0][    NUM_VCS-1:0]              vc_mask,
    input  logic         [REQUESTERS-1:0]                               request_abort,
    input  logic         [   NUM_VCS-1:0]                               vc_available,
    input  logic                                                        vc_live,
    input  logic                                                        vc_release,
    input  logic         [      VC_W-1:0]                               vc_release_vc,
    output logic         [REQUESTERS-1:0]                               vc_eligible,
    output logic         [REQUESTERS-1:0]                               vc_grant,
    output logic         [REQUESTERS-1:0][       VC_W-1:0]              vc_grant_vc,
    output logic         [   NUM_VCS-1:0]                               vc_busy,
    output logic         [   NUM_VCS-1:0][REQUESTER_W-1:0]              vc_owner,
    // Output queues
    input  logic         [ NUM_PORTS-1:0]                               in_valid,
    input  xbar_word_t   [ NUM_PORTS-1:0]                               in_word,
    output logic         [ NUM_PORTS-1:0][    NUM_VCS-1:0]              available,
    output logic         [ NUM_PORTS-1:0]                               dead,
    input  logic         [ NUM_PORTS-1:0]                               spend,
    input  logic         [ NUM_PORTS-1:0][       VC_W-1:0]              spend_vc,
    input  logic         [ NUM_PORTS-1:0]                               rx_valid,
    input  logic         [ NUM_PORTS-1:0][       VC_W-1:0]              rx_vc,
    input  logic         [ NUM_PORTS-1:0]                               load,
    input  logic         [ NUM_PORTS-1:0][    NUM_VCS-1:0][ HELD_W-1:0] load_count,
    output logic         [ NUM_PORTS-1:0]                               tx_valid,
    output logic         [ NUM_PORTS-1:0][       VC_W-1:0]              tx_vc,
    output flit_t        [ NUM_PORTS-1:0]                               tx_flit,
    input  logic         [ NUM_PORTS-1:0]                               tx_ready,
    input  cfg_t                                                        cfg_value,
    input  logic         [ NUM_PORTS-1:0]                               port_live,
    input  logic         [ NUM_PORTS-1:0]                               port_dead,
    output logic         [ NUM_PORTS-1:0][ ESTIMATE_W-1:0]              estimate,
    output logic         [ NUM_PORTS-1:0][     HINT_W-1:0]              hint,
    output outq_events_t [ NUM_PORTS-1:0]                               events,
    output logic                                                        spare
);

  // ---------------------------------------------------------------------------
  // Subswitch
  // ---------------------------------------------------------------------------

  logic       [GROUP_SIZE-1:0][GROUP_SIZE-1:0] select;
  xbar_word_t [GROUP_SIZE-1:0]                 launch_word;

  hmk_swalloc #(
      .NUM_INPUTS (GROUP_SIZE),
      .NUM_OUTPUTS(GROUP_SIZE)
  ) u_swalloc (
      .clk           (clk),
      .rst_n         (rst_n),
      .front_valid   (front_valid),
      .front_word    (front_word),
      .front_index   (front_index),
      .front_abort   (front_abort),
      .escape_hold   (escape_hold),
      .route_valid   (route_valid),
      .route_port    (route_port),
      .route_rewrite (route_rewrite),
      .va_eligible   (va_eligible),
      .va_grant      (va_grant),
      .va_grant_vc   (va_grant_vc),
      .available     (sub_available),
      .dead          (sub_dead),
      .allocated     (allocated),
      .allocated_port(allocated_port),
      .allocated_vc  (allocated_vc),
      .pop           (pop),
      .pop_vc        (pop_vc),
      .spend         (sub_spend),
      .release_valid (sub_release),
      .grant_vc      (sub_grant_vc),
      .select        (select),
      .launch_word   (launch_word)
  );

  hmk_xbar #(
      .NUM_INPUTS (GROUP_SIZE),
      .NUM_OUTPUTS(GROUP_SIZE)
  ) u_xbar (
      .clk        (clk),
      .rst_n      (rst_n),
      .launch     (pop),
      .launch_word(launch_word),
      .select     (select),
      .out_valid  (sub_valid),
      .out_word   (sub_word)
  );

  // ---------------------------------------------------------------------------
  // VC allocator
  // ---------------------------------------------------------------------------

  hmk_vcalloc #(
      .PORT      (1),
      .NUM_INPUTS(NUM_PORTS)
  ) u_vcalloc (
      .clk          (clk),
      .rst_n        (rst_n),
      .request      (request),
      .vc_mask      (vc_mask),
      .abort        (request_abort),
      .available    (vc_available),
      .live         (vc_live),
      .release_valid(vc_release),
      .release_vc   (vc_release_vc),
      .eligible     (vc_eligible),
      .grant        (vc_grant),
      .grant_vc     (vc_grant_vc),
      .busy         (vc_busy),
      .owner        (vc_owner)
  );

  // ---------------------------------------------------------------------------
  // Output queues
  // ---------------------------------------------------------------------------

  hmk_xbar_if xbar[NUM_PORTS] ();
  hmk_outcredit_if credit[NUM_PORTS] ();
  hmk_credit_if rx_credit[NUM_PORTS] ();
  hmk_mirror_if mirror[NUM_PORTS] ();
  hmk_txq_if tx[NUM_PORTS] ();
  hmk_cfg_if settings ();

  logic [NUM_PORTS-1:0] unread;

  assign settings.cfg       = cfg_value;
  assign settings.port_live = port_live;
  assign settings.port_dead = port_dead;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign xbar[p].valid           = in_valid[p];
    assign xbar[p].word            = in_word[p];
    assign available[p]            = credit[p].available;
    assign dead[p]                 = credit[p].dead;
    assign credit[p].spend         = spend[p];
    assign credit[p].spend_vc      = spend_vc[p];
    assign credit[p].release_valid = 1'b0;
    assign credit[p].release_vc    = '0;
    assign rx_credit[p].valid      = rx_valid[p];
    assign rx_credit[p].vc         = rx_vc[p];
    assign mirror[p].load          = load[p];
    assign mirror[p].count         = load_count[p];
    assign tx_valid[p]             = tx[p].valid;
    assign tx_vc[p]                = tx[p].vc;
    assign tx_flit[p]              = tx[p].flit;
    assign tx[p].ready             = tx_ready[p];
    assign unread[p]               = ^{credit[p].release_valid, credit[p].release_vc};

    hmk_outq #(
        .PORT(p)
    ) u_outq (
        .clk      (clk),
        .rst_n    (rst_n),
        .in       (xbar[p]),
        .credit   (credit[p]),
        .rx_credit(rx_credit[p]),
        .mirror   (mirror[p]),
        .tx       (tx[p]),
        .cfg      (settings),
        .estimate (estimate[p]),
        .hint     (hint[p]),
        .port_dead(1'b0),
        .events   (events[p])
    );
  end

  assign spare = ^{unread, settings.cfg};

endmodule
