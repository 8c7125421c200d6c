// =============================================================================
// hmk_route_cover.sv
// Route cover points
// =============================================================================

module hmk_route_cover (
    input logic                   clk,
    input logic                   rst_n,
    input hmk_pkg::route_events_t events
);

  route_drop_range:         cover property (@(posedge clk) disable iff (!rst_n) events.drop_range);
  route_drop_invalid:       cover property (@(posedge clk) disable iff (!rst_n) events.drop_invalid);
  route_drop_uncorrectable: cover property (@(posedge clk) disable iff (!rst_n) events.drop_uncorrectable);
  route_drop_no_port:       cover property (@(posedge clk) disable iff (!rst_n) events.drop_no_port);
  route_stamp:              cover property (@(posedge clk) disable iff (!rst_n) events.stamp);
  route_stamp_epoch:        cover property (@(posedge clk) disable iff (!rst_n) events.stamp_epoch);
  route_stamp_vc0:          cover property (@(posedge clk) disable iff (!rst_n) events.stamp_vc0);
  route_leave:              cover property (@(posedge clk) disable iff (!rst_n) events.leave);
  route_leave_epoch:        cover property (@(posedge clk) disable iff (!rst_n) events.leave_epoch);
  route_leave_vc0:          cover property (@(posedge clk) disable iff (!rst_n) events.leave_vc0);

endmodule
