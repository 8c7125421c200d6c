// =============================================================================
// route_access_driver.sv
// Drives the table access command from plain bits
// =============================================================================

module route_access_driver (
          hmk_table_access_if.mgmt                       access,
    input logic                                          req,
    input logic                    [                1:0] cmd,
    input logic                    [hmk_pkg::DEST_W-1:0] row,
    input logic                                          epoch,
    input hmk_pkg::route_entry_t                         wdata
);

  typedef access.table_cmd_e command_e;

  assign access.req   = req;
  assign access.cmd   = command_e'(cmd);
  assign access.row   = row;
  assign access.epoch = epoch;
  assign access.wdata = wdata;

endmodule
