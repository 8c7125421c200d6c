// =============================================================================
// hmk_lookup_if.sv
// Route unit to route table, one lookup per cycle
// =============================================================================

interface hmk_lookup_if;
  import hmk_pkg::*;

  logic                        req;
  logic           [DEST_W-1:0] dest;
  logic                        epoch;
  logic           [  VC_W-1:0] vc;
  logic                        gnt;

  // Response is the row as read; cancel marks a non-zero syndrome, and the
  // corrected response follows in a later cycle
  logic                        rsp_valid;
  logic                        rsp_cancel;
  logic           [  VC_W-1:0] rsp_vc;
  lookup_status_e              rsp_status;
  route_entry_t                rsp_entry;

  modport route(
      output req,
      output dest,
      output epoch,
      output vc,
      input gnt,
      input rsp_valid,
      input rsp_cancel,
      input rsp_vc,
      input rsp_status,
      input rsp_entry
  );
  modport table_side(
      input req,
      input dest,
      input epoch,
      input vc,
      output gnt,
      output rsp_valid,
      output rsp_cancel,
      output rsp_vc,
      output rsp_status,
      output rsp_entry
  );
endinterface
