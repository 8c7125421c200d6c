// =============================================================================
// hmk_inbuf_cover.sv
// Input buffer cover points
// =============================================================================

module hmk_inbuf_cover (
    input logic                   clk,
    input logic                   rst_n,
    input hmk_pkg::inbuf_events_t events
);

  inbuf_ecc_corrected:    cover property (@(posedge clk) disable iff (!rst_n) events.ecc_corrected);
  inbuf_head_discard:     cover property (@(posedge clk) disable iff (!rst_n) events.head_discard);
  inbuf_body_error:       cover property (@(posedge clk) disable iff (!rst_n) events.body_error);
  inbuf_flush:            cover property (@(posedge clk) disable iff (!rst_n) events.flush);
  inbuf_credit_violation: cover property (@(posedge clk) disable iff (!rst_n) events.credit_violation);
  inbuf_protocol_error:   cover property (@(posedge clk) disable iff (!rst_n) events.protocol_error);
  inbuf_link_close:       cover property (@(posedge clk) disable iff (!rst_n) events.link_close);
  inbuf_truncation:       cover property (@(posedge clk) disable iff (!rst_n) events.truncation);
  inbuf_flit_in:          cover property (@(posedge clk) disable iff (!rst_n) events.flit_in);
  inbuf_packet_in:        cover property (@(posedge clk) disable iff (!rst_n) events.packet_in);

endmodule
