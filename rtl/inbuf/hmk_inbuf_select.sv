// =============================================================================
// hmk_inbuf_select.sv
// Two-way select steered by a late VC strobe
// =============================================================================

// The hierarchy is kept, so that synthesis maps the strobe decode and the
// select on their own and does not move the strobe back into the logic that
// computes both values. Each instance decodes the strobe itself, which keeps
// the decode next to the muxes it drives.
(* keep_hierarchy *)
module hmk_inbuf_select #(
    parameter int unsigned WIDTH = 1
) (
    input  logic                     strobe,
    input  logic [hmk_pkg::VC_W-1:0] strobe_vc,
    input  logic [hmk_pkg::VC_W-1:0] vc,
    input  logic [        WIDTH-1:0] when_low,
    input  logic [        WIDTH-1:0] when_high,
    output logic [        WIDTH-1:0] out
);

  assign out = (strobe && (strobe_vc == vc)) ? when_high : when_low;

endmodule
