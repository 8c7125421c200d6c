// =============================================================================
// hmk_table_access_if.sv
// Management access to the route table copies
// =============================================================================

interface hmk_table_access_if;
  import hmk_pkg::*;

  typedef enum logic [1:0] {
    TABLE_READ  = 2'd0,
    TABLE_WRITE = 2'd1,
    TABLE_CLONE = 2'd2
  } table_cmd_e;

  logic                      req;
  table_cmd_e                cmd;
  logic         [DEST_W-1:0] row;
  logic                      epoch;
  route_entry_t              wdata;
  logic                      busy;

  logic                      done;
  route_entry_t              rdata;
  logic                      rdata_corrected;
  logic                      rdata_uncorrectable;

  logic                      clone_active;

  modport mgmt(
      output req,
      output cmd,
      output row,
      output epoch,
      output wdata,
      input busy,
      input done,
      input rdata,
      input rdata_corrected,
      input rdata_uncorrectable,
      input clone_active
  );
  modport table_side(
      input req,
      input cmd,
      input row,
      input epoch,
      input wdata,
      output busy,
      output done,
      output rdata,
      output rdata_corrected,
      output rdata_uncorrectable,
      output clone_active
  );
endinterface
