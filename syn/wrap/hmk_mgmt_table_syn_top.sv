// =============================================================================
// hmk_mgmt_table_syn_top.sv
// Flat-port synthesis top for hmk_mgmt_table
// =============================================================================

module hmk_mgmt_table_syn_top
  import hmk_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    output logic         [NUM_GROUPS-1:0]             access_req,
    output logic         [NUM_GROUPS-1:0][       1:0] access_cmd,
    output logic         [NUM_GROUPS-1:0][DEST_W-1:0] access_row,
    output logic         [NUM_GROUPS-1:0]             access_epoch,
    output route_entry_t [NUM_GROUPS-1:0]             access_wdata,
    input  logic         [NUM_GROUPS-1:0]             access_busy,
    input  logic         [NUM_GROUPS-1:0]             access_done,
    input  route_entry_t [NUM_GROUPS-1:0]             access_rdata,
    input  logic         [NUM_GROUPS-1:0]             access_rdata_corrected,
    input  logic         [NUM_GROUPS-1:0]             access_rdata_uncorrectable,
    input  logic         [NUM_GROUPS-1:0]             access_clone_active,
    input  logic                                      start,
    input  logic         [           1:0]             command,
    input  logic         [    DEST_W-1:0]             row,
    input  logic                                      epoch,
    input  logic         [           1:0]             copy,
    input  route_entry_t                              wdata,
    output logic                                      busy,
    output logic                                      done,
    output logic                                      corrected,
    output logic                                      uncorrectable,
    output logic                                      rejected,
    output logic                                      clone_active,
    output logic                                      rdata_load,
    output route_entry_t                              rdata,
    output logic                                      finish,
    output logic                                      clone_finish,
    output logic                                      upset_corrected
);

  hmk_table_access_if access[NUM_GROUPS] ();

  // Route table copies
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    assign access_req[g]                 = access[g].req;
    assign access_cmd[g]                 = access[g].cmd;
    assign access_row[g]                 = access[g].row;
    assign access_epoch[g]               = access[g].epoch;
    assign access_wdata[g]               = access[g].wdata;
    assign access[g].busy                = access_busy[g];
    assign access[g].done                = access_done[g];
    assign access[g].rdata               = access_rdata[g];
    assign access[g].rdata_corrected     = access_rdata_corrected[g];
    assign access[g].rdata_uncorrectable = access_rdata_uncorrectable[g];
    assign access[g].clone_active        = access_clone_active[g];
  end

  hmk_mgmt_table u_table (
      .clk            (clk),
      .rst_n          (rst_n),
      .access         (access),
      .start          (start),
      .command        (command),
      .row            (row),
      .epoch          (epoch),
      .copy           (copy),
      .wdata          (wdata),
      .busy           (busy),
      .done           (done),
      .corrected      (corrected),
      .uncorrectable  (uncorrectable),
      .rejected       (rejected),
      .clone_active   (clone_active),
      .rdata_load     (rdata_load),
      .rdata          (rdata),
      .finish         (finish),
      .clone_finish   (clone_finish),
      .upset_corrected(upset_corrected)
  );

endmodule
