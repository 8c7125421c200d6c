// =============================================================================
// hmk_credit_assign_syn_top.sv
// Flat-port synthesis top for hmk_credit_assign
// =============================================================================

module hmk_credit_assign_syn_top
  import hmk_pkg::*;
#(
    localparam int unsigned ROWS    = NUM_PORTS / GROUP_SIZE,
    localparam int unsigned HOLD    = 4,
    localparam int unsigned LOCAL_W = $clog2(GROUP_SIZE),
    localparam int unsigned HOLD_W  = $clog2(HOLD + 1)
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic [NUM_VCS-1:0]                          available,
    output logic                                        spend,
    output logic [   VC_W-1:0]                          spend_vc,
    output logic [NUM_VCS-1:0]                          banked,
    output logic                                        give_back,
    output logic [   VC_W-1:0]                          give_back_vc,
    input  logic [NUM_VCS-1:0]                          vc_busy,
    input  logic [NUM_VCS-1:0][ PORT_W-1:0]             vc_owner,
    input  logic [NUM_VCS-1:0]                          vc_next_valid,
    input  logic [NUM_VCS-1:0][ PORT_W-1:0]             vc_next,
    input  logic                                        release_valid,
    input  logic [   VC_W-1:0]                          release_vc,
    input  logic [   ROWS-1:0][NUM_VCS-1:0]             spent,
    input  logic [   ROWS-1:0][NUM_VCS-1:0]             tail_passed,
    input  logic [   ROWS-1:0][NUM_VCS-1:0][HOLD_W-1:0] returned,
    output logic [   ROWS-1:0][NUM_VCS-1:0]             assign_credit,
    output logic [NUM_VCS-1:0][LOCAL_W-1:0]             assign_tag,
    output logic [   ROWS-1:0][NUM_VCS-1:0]             recall,
    output logic                                        corrected
);

  hmk_credit_assign #(
      .ROWS(ROWS),
      .HOLD(HOLD)
  ) u_assign (
      .clk          (clk),
      .rst_n        (rst_n),
      .available    (available),
      .spend        (spend),
      .spend_vc     (spend_vc),
      .banked       (banked),
      .give_back    (give_back),
      .give_back_vc (give_back_vc),
      .vc_busy      (vc_busy),
      .vc_owner     (vc_owner),
      .vc_next_valid(vc_next_valid),
      .vc_next      (vc_next),
      .release_valid(release_valid),
      .release_vc   (release_vc),
      .spent        (spent),
      .tail_passed  (tail_passed),
      .returned     (returned),
      .assign_credit(assign_credit),
      .assign_tag   (assign_tag),
      .recall       (recall),
      .corrected    (corrected)
  );

endmodule
