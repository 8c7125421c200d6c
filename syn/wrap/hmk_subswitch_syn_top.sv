// =============================================================================
// hmk_subswitch_syn_top.sv
// Flat-port synthesis top for hmk_subswitch
// =============================================================================

module hmk_subswitch_syn_top
  import hmk_pkg::*;
#(
    localparam int unsigned OUTPUTS = 1,
    localparam int unsigned WORD_W  = 16,
    localparam int unsigned HOLD    = 4,
    localparam int unsigned AGE_W   = 3,
    localparam int unsigned LOCAL_W = $clog2(GROUP_SIZE),
    localparam int unsigned HOLD_W  = $clog2(HOLD + 1),
    localparam int unsigned LANES   = 2
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic [GROUP_SIZE-1:0]                           bus_valid,
    input  logic [GROUP_SIZE-1:0][ WORD_W-1:0]              bus_word,
    input  logic [GROUP_SIZE-1:0][   VC_W-1:0]              bus_in_vc,
    input  logic [GROUP_SIZE-1:0][LOCAL_W-1:0]              bus_target,
    input  logic [GROUP_SIZE-1:0][   VC_W-1:0]              bus_out_vc,
    input  logic [GROUP_SIZE-1:0]                           bus_first,
    input  logic [GROUP_SIZE-1:0]                           bus_last,
    input  logic [GROUP_SIZE-1:0]                           bus_error,
    output logic [GROUP_SIZE-1:0][NUM_VCS-1:0]              slot_free,
    input  logic [   OUTPUTS-1:0]                           dead,
    input  logic [   OUTPUTS-1:0][NUM_VCS-1:0]              owner_here,
    input  logic [   OUTPUTS-1:0][NUM_VCS-1:0][LOCAL_W-1:0] owner_local,
    input  logic [   OUTPUTS-1:0][NUM_VCS-1:0]              assign_credit,
    input  logic [   OUTPUTS-1:0][NUM_VCS-1:0][LOCAL_W-1:0] assign_tag,
    input  logic [   OUTPUTS-1:0][NUM_VCS-1:0]              recall,
    output logic [   OUTPUTS-1:0][NUM_VCS-1:0]              spent,
    output logic [   OUTPUTS-1:0][NUM_VCS-1:0]              tail_passed,
    output logic [   OUTPUTS-1:0][NUM_VCS-1:0][ HOLD_W-1:0] returned,
    input  logic                                            age_tick,
    input  logic [   OUTPUTS-1:0][  LANES-1:0]              take,
    output logic [   OUTPUTS-1:0][  LANES-1:0]              head_valid,
    output logic [   OUTPUTS-1:0][  LANES-1:0][ WORD_W-1:0] head_word,
    output logic [   OUTPUTS-1:0][  LANES-1:0][   VC_W-1:0] head_vc,
    output logic [   OUTPUTS-1:0][  LANES-1:0]              head_last,
    output logic [   OUTPUTS-1:0][  LANES-1:0]              head_paid,
    output logic [   OUTPUTS-1:0][  LANES-1:0][  AGE_W-1:0] head_age,
    output logic                                            corrected
);

  // Reduced for layout to one output of eight and a 16-bit word, because the
  // full subswitch is about 150,000 cells. The eight inputs, four VCs, buffer
  // depth, order matrix and every stage of an output are kept, and the word
  // path repeats the same logic in every bit.
  hmk_subswitch #(
      .OUTPUTS(OUTPUTS),
      .HOLD   (HOLD),
      .AGE_W  (AGE_W),
      .word_t (logic [WORD_W-1:0])
  ) u_subswitch (
      .clk          (clk),
      .rst_n        (rst_n),
      .bus_valid    (bus_valid),
      .bus_word     (bus_word),
      .bus_in_vc    (bus_in_vc),
      .bus_target   (bus_target),
      .bus_out_vc   (bus_out_vc),
      .bus_first    (bus_first),
      .bus_last     (bus_last),
      .bus_error    (bus_error),
      .slot_free    (slot_free),
      .dead         (dead),
      .owner_here   (owner_here),
      .owner_local  (owner_local),
      .assign_credit(assign_credit),
      .assign_tag   (assign_tag),
      .recall       (recall),
      .spent        (spent),
      .tail_passed  (tail_passed),
      .returned     (returned),
      .age_tick     (age_tick),
      .take         (take),
      .head_valid   (head_valid),
      .head_word    (head_word),
      .head_vc      (head_vc),
      .head_last    (head_last),
      .head_paid    (head_paid),
      .head_age     (head_age),
      .corrected    (corrected)
  );

endmodule
