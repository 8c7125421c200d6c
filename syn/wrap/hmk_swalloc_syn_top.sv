// =============================================================================
// hmk_swalloc_syn_top.sv
// Flat-port synthesis top for hmk_swalloc
// =============================================================================

module hmk_swalloc_syn_top
  import hmk_pkg::*;
#(
    localparam int unsigned REQUESTERS = NUM_PORTS * NUM_VCS
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic       [ NUM_PORTS-1:0][  NUM_VCS-1:0]              front_valid,
    input  logic       [ NUM_PORTS-1:0][  NUM_VCS-1:0]              front_next_valid,
    input  flit_word_t [ NUM_PORTS-1:0][  NUM_VCS-1:0]              front_word,
    input  logic       [ NUM_PORTS-1:0][  NUM_VCS-1:0][INDEX_W-1:0] front_index,
    input  logic       [ NUM_PORTS-1:0][  NUM_VCS-1:0]              front_abort,
    input  logic       [ NUM_PORTS-1:0][  NUM_VCS-1:0]              escape_hold,
    input  logic       [ NUM_PORTS-1:0][  NUM_VCS-1:0]              route_valid,
    input  logic       [ NUM_PORTS-1:0][  NUM_VCS-1:0][ PORT_W-1:0] route_port,
    input  logic       [ NUM_PORTS-1:0][  NUM_VCS-1:0][NUM_VCS-1:0] route_mask,
    input  rewrite_t   [ NUM_PORTS-1:0][  NUM_VCS-1:0]              route_rewrite,
    input  logic       [REQUESTERS-1:0]                             va_eligible,
    input  logic       [REQUESTERS-1:0]                             va_grant,
    input  logic       [REQUESTERS-1:0][     VC_W-1:0]              va_grant_vc,
    input  logic       [REQUESTERS-1:0]                             va_active,
    input  logic       [ NUM_PORTS-1:0][  NUM_VCS-1:0]              available,
    input  logic       [ NUM_PORTS-1:0]                             dead,
    output logic       [REQUESTERS-1:0]                             granted,
    output logic       [REQUESTERS-1:0]                             acknowledge,
    output logic       [REQUESTERS-1:0]                             ended,
    output logic       [REQUESTERS-1:0]                             allocated,
    output logic       [REQUESTERS-1:0][   PORT_W-1:0]              allocated_port,
    output logic       [REQUESTERS-1:0][     VC_W-1:0]              allocated_vc,
    output logic       [ NUM_PORTS-1:0]                             pop,
    output logic       [ NUM_PORTS-1:0][     VC_W-1:0]              pop_vc,
    output logic       [ NUM_PORTS-1:0]                             spend,
    output logic       [ NUM_PORTS-1:0][     VC_W-1:0]              grant_vc,
    output logic       [ NUM_PORTS-1:0][NUM_PORTS-1:0]              select,
    output logic       [ NUM_PORTS-1:0]                             release_valid,
    output logic       [ NUM_PORTS-1:0][     VC_W-1:0]              release_vc,
    output xbar_word_t [ NUM_PORTS-1:0]                             launch_word,
    output logic                                                    corrected
);

  hmk_swalloc #(
      .NUM_INPUTS (NUM_PORTS),
      .NUM_OUTPUTS(NUM_PORTS)
  ) u_swalloc (
      .clk             (clk),
      .rst_n           (rst_n),
      .front_valid     (front_valid),
      .front_next_valid(front_next_valid),
      .front_word      (front_word),
      .front_index     (front_index),
      .front_abort     (front_abort),
      .escape_hold     (escape_hold),
      .route_valid     (route_valid),
      .route_port      (route_port),
      .route_mask      (route_mask),
      .route_rewrite   (route_rewrite),
      .va_eligible     (va_eligible),
      .va_grant        (va_grant),
      .va_grant_vc     (va_grant_vc),
      .va_active       (va_active),
      .available       (available),
      .dead            (dead),
      .granted         (granted),
      .acknowledge     (acknowledge),
      .ended           (ended),
      .allocated       (allocated),
      .allocated_port  (allocated_port),
      .allocated_vc    (allocated_vc),
      .pop             (pop),
      .pop_vc          (pop_vc),
      .spend           (spend),
      .grant_vc        (grant_vc),
      .select          (select),
      .release_valid   (release_valid),
      .release_vc      (release_vc),
      .launch_word     (launch_word),
      .corrected       (corrected)
  );

endmodule
