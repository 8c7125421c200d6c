// =============================================================================
// hmk_vcalloc_syn_top.sv
// Flat-port synthesis top for hmk_vcalloc
// =============================================================================

module hmk_vcalloc_syn_top
  import hmk_pkg::*;
#(
    localparam int unsigned REQUESTERS  = NUM_PORTS * NUM_VCS,
    localparam int unsigned REQUESTER_W = $clog2(REQUESTERS)
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic [REQUESTERS-1:0]                  request,
    input  logic [REQUESTERS-1:0][    NUM_VCS-1:0] vc_mask,
    input  logic [REQUESTERS-1:0]                  abort,
    input  logic [REQUESTERS-1:0][       VC_W-1:0] abort_vc,
    input  logic [   NUM_VCS-1:0]                  available,
    input  logic                                   live,
    input  logic                                   release_valid,
    input  logic [      VC_W-1:0]                  release_vc,
    output logic [REQUESTERS-1:0]                  eligible,
    output logic [REQUESTERS-1:0]                  grant,
    output logic [REQUESTERS-1:0][       VC_W-1:0] grant_vc,
    output logic [   NUM_VCS-1:0]                  busy,
    output logic [   NUM_VCS-1:0][REQUESTER_W-1:0] owner,
    output logic [   NUM_VCS-1:0]                  next_valid,
    output logic [   NUM_VCS-1:0][REQUESTER_W-1:0] next_owner,
    output logic [REQUESTERS-1:0]                  active,
    output logic                                   corrected
);

`ifdef HMK_LARGE
  // PORT keeps its default, as in hmk_switch_large
  localparam int unsigned PORT = 0;
  localparam bit ABORT_BY_VC = 1'b1;
  localparam bit STAGED = 1'b0;
`else
  // Output port 1 of hmk_switch stands for all eight
  localparam int unsigned PORT = 1;
  localparam bit ABORT_BY_VC = 1'b0;
  localparam bit STAGED = 1'b1;
`endif

  hmk_vcalloc #(
      .PORT       (PORT),
      .NUM_INPUTS (NUM_PORTS),
      .NEXT_OWNER (1'b1),
      .ABORT_BY_VC(ABORT_BY_VC),
      .STAGED     (STAGED)
  ) u_vcalloc (
      .clk          (clk),
      .rst_n        (rst_n),
      .request      (request),
      .vc_mask      (vc_mask),
      .abort        (abort),
      .abort_vc     (abort_vc),
      .available    (available),
      .live         (live),
      .release_valid(release_valid),
      .release_vc   (release_vc),
      .eligible     (eligible),
      .grant        (grant),
      .grant_vc     (grant_vc),
      .busy         (busy),
      .owner        (owner),
      .next_valid   (next_valid),
      .next_owner   (next_owner),
      .active       (active),
      .corrected    (corrected)
  );

endmodule
