// =============================================================================
// hmk_outq_cover.sv
// Output queue cover points
// =============================================================================

module hmk_outq_cover (
    input logic                  clk,
    input logic                  rst_n,
    input hmk_pkg::outq_events_t events,
    input logic                  vote_corrected
);

  outq_ecc_corrected:  cover property (@(posedge clk) disable iff (!rst_n) events.ecc_corrected);
  outq_xbar_error:     cover property (@(posedge clk) disable iff (!rst_n) events.xbar_error);
  outq_error_end_out:  cover property (@(posedge clk) disable iff (!rst_n) events.error_end_out);
  outq_flit_out:       cover property (@(posedge clk) disable iff (!rst_n) events.flit_out);
  outq_packet_out:     cover property (@(posedge clk) disable iff (!rst_n) events.packet_out);
  outq_leave:          cover property (@(posedge clk) disable iff (!rst_n) events.leave);
  outq_leave_epoch:    cover property (@(posedge clk) disable iff (!rst_n) events.leave_epoch);
  outq_leave_vc0:      cover property (@(posedge clk) disable iff (!rst_n) events.leave_vc0);
  outq_vote_corrected: cover property (@(posedge clk) disable iff (!rst_n) vote_corrected);

endmodule
