// =============================================================================
// hmk_link_cover.sv
// Link cover points
// =============================================================================

module hmk_link_cover (
    input logic                  clk,
    input logic                  rst_n,
    input hmk_pkg::link_events_t events
);

  link_crc_error:         cover property (@(posedge clk) disable iff (!rst_n) events.crc_error);
  link_replay:            cover property (@(posedge clk) disable iff (!rst_n) events.replay);
  link_link_death:        cover property (@(posedge clk) disable iff (!rst_n) events.link_death);
  link_retrain:           cover property (@(posedge clk) disable iff (!rst_n) events.retrain);
  link_replay_truncated:  cover property (@(posedge clk) disable iff (!rst_n) events.replay_truncated);
  link_ecc_corrected:     cover property (@(posedge clk) disable iff (!rst_n) events.ecc_corrected);
  link_ecc_uncorrectable: cover property (@(posedge clk) disable iff (!rst_n) events.ecc_uncorrectable);
  link_protocol_error:    cover property (@(posedge clk) disable iff (!rst_n) events.protocol_error);
  link_replay_unresolved: cover property (@(posedge clk) disable iff (!rst_n) events.replay_unresolved);

endmodule
