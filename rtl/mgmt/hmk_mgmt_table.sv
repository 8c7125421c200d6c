// =============================================================================
// hmk_mgmt_table.sv
// Indirect route table commands
// =============================================================================

module hmk_mgmt_table
  import hmk_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
           hmk_table_access_if.mgmt              access         [NUM_GROUPS],
    input  logic                                 start,
    input  logic                    [       1:0] command,
    input  logic                    [DEST_W-1:0] row,
    input  logic                                 epoch,
    input  logic                    [       1:0] copy,
    input  route_entry_t                         wdata,
    output logic                                 busy,
    output logic                                 done,
    output logic                                 corrected,
    output logic                                 uncorrectable,
    output logic                                 rejected,
    output logic                                 clone_active,
    output logic                                 rdata_load,
    output route_entry_t                         rdata,
    output logic                                 finish,
    output logic                                 clone_finish,
    output logic                                 upset_corrected
);

  localparam logic [1:0] COMMAND_NONE = 2'd0;
  localparam logic [1:0] COMMAND_READ = 2'd1;
  localparam logic [1:0] COMMAND_WRITE = 2'd2;
  localparam logic [1:0] COMMAND_CLONE = 2'd3;

  typedef enum logic [1:0] {
    TABLE_IDLE,
    TABLE_WAIT,
    TABLE_RUN
  } state_e;

  // Codes of the table_cmd_e of hmk_table_access_if
  localparam logic [1:0] TABLE_READ = 2'd0;
  localparam logic [1:0] TABLE_WRITE = 2'd1;
  localparam logic [1:0] TABLE_CLONE = 2'd2;

  typedef struct packed {
    state_e                state;
    logic [1:0]            cmd;
    logic [DEST_W-1:0]     row;
    logic                  epoch;
    route_entry_t          wdata;
    logic [NUM_GROUPS-1:0] target;
    logic [NUM_GROUPS-1:0] pending;
    logic [NUM_GROUPS-1:0] req;
    logic [1:0]            copy;
    logic                  done;
    logic                  corrected;
    logic                  uncorrectable;
    logic                  rejected;
    logic                  finish;
    logic                  clone_seen;
    route_entry_t          rdata;
    logic                  rdata_load;
  } sequencer_t;

  sequencer_t                    sequencer_q;
  sequencer_t                    sequencer_d;

  state_e                        state_q;
  logic         [           1:0] cmd_q;
  logic         [    DEST_W-1:0] row_q;
  logic                          epoch_q;
  route_entry_t                  wdata_q;
  logic         [NUM_GROUPS-1:0] target_q;
  logic         [NUM_GROUPS-1:0] pending_q;
  logic         [NUM_GROUPS-1:0] req_q;
  logic         [           1:0] copy_q;
  logic                          done_q;
  logic                          corrected_q;
  logic                          uncorrectable_q;
  logic                          rejected_q;
  logic                          finish_q;
  logic                          clone_seen_q;
  route_entry_t                  rdata_q;
  logic                          rdata_load_q;

  logic         [NUM_GROUPS-1:0] copy_busy;
  logic         [NUM_GROUPS-1:0] copy_done;
  logic         [NUM_GROUPS-1:0] copy_clone;
  route_entry_t [NUM_GROUPS-1:0] copy_rdata;
  logic         [NUM_GROUPS-1:0] copy_corrected;
  logic         [NUM_GROUPS-1:0] copy_uncorrectable;
  logic         [NUM_GROUPS-1:0] copy_onehot;
  logic                          copy_valid;
  logic                          row_valid;
  logic                          refuse;
  logic         [NUM_GROUPS-1:0] pending_d;
  logic                          read_done;
  route_entry_t                  read_data;
  logic                          read_corrected;
  logic                          read_uncorrectable;

  // ---------------------------------------------------------------------------
  // Table copies
  // ---------------------------------------------------------------------------

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_copy
    assign access[g].req = req_q[g];
    typedef access[g].table_cmd_e table_cmd_t;

    assign access[g].cmd         = table_cmd_t'(cmd_q);
    assign access[g].row         = row_q;
    assign access[g].epoch       = epoch_q;
    assign access[g].wdata       = wdata_q;
    assign copy_busy[g]          = access[g].busy;
    assign copy_done[g]          = access[g].done;
    assign copy_clone[g]         = access[g].clone_active;
    assign copy_rdata[g]         = access[g].rdata;
    assign copy_corrected[g]     = access[g].rdata_corrected;
    assign copy_uncorrectable[g] = access[g].rdata_uncorrectable;
  end

  assign clone_active = |copy_clone;

  // ---------------------------------------------------------------------------
  // Command check
  // ---------------------------------------------------------------------------

  assign copy_valid = (32'(copy) < NUM_GROUPS);
  assign copy_onehot = NUM_GROUPS'(1) << copy;
  assign row_valid = (32'(row) < TABLE_ROWS);
  assign refuse = (state_q != TABLE_IDLE) || (command != COMMAND_CLONE && !row_valid)
      || (command == COMMAND_READ && !copy_valid) || (command == COMMAND_CLONE && clone_active);

  // ---------------------------------------------------------------------------
  // Read result of the selected copy
  // ---------------------------------------------------------------------------

  always_comb begin
    read_done          = 1'b0;
    read_data          = '0;
    read_corrected     = 1'b0;
    read_uncorrectable = 1'b0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (32'(copy_q) == g) begin
        read_done          = copy_done[g];
        read_data          = copy_rdata[g];
        read_corrected     = copy_corrected[g];
        read_uncorrectable = copy_uncorrectable[g];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  assign pending_d = pending_q & ~copy_done;

  always_comb begin
    sequencer_d = sequencer_q;

    sequencer_d.req = '0;
    sequencer_d.finish = 1'b0;
    sequencer_d.rdata_load = 1'b0;

    // New command
    if (start && command != COMMAND_NONE) begin
      sequencer_d.done = 1'b0;
      sequencer_d.corrected = 1'b0;
      sequencer_d.uncorrectable = 1'b0;
      sequencer_d.rejected = refuse;
      if (!refuse) begin
        sequencer_d.state = TABLE_WAIT;
        sequencer_d.row = row;
        sequencer_d.epoch = epoch;
        sequencer_d.wdata = wdata;
        sequencer_d.copy = copy;
        sequencer_d.target = (command == COMMAND_READ) ? copy_onehot : '1;
        unique case (command)
          COMMAND_READ:  sequencer_d.cmd = TABLE_READ;
          COMMAND_WRITE: sequencer_d.cmd = TABLE_WRITE;
          default:       sequencer_d.cmd = TABLE_CLONE;
        endcase
      end
    end

    unique case (state_q)
      TABLE_WAIT: begin
        if ((copy_busy & target_q) == '0) begin
          sequencer_d.req = target_q;
          sequencer_d.pending = target_q;
          sequencer_d.state = TABLE_RUN;
        end
      end
      TABLE_RUN: begin
        sequencer_d.pending = pending_d;
        if (cmd_q == TABLE_READ && read_done) begin
          sequencer_d.rdata = read_data;
          sequencer_d.corrected = read_corrected;
          sequencer_d.uncorrectable = read_uncorrectable;
          sequencer_d.rdata_load = 1'b1;
        end
        if (pending_d == '0) begin
          sequencer_d.state  = TABLE_IDLE;
          sequencer_d.done   = 1'b1;
          sequencer_d.finish = 1'b1;
        end
      end
      default: ;
    endcase

    sequencer_d.clone_seen = clone_active;
  end

  hmk_tmr_reg #(
      .WIDTH      ($bits(sequencer_t)),
      .RESET_VALUE('0)
  ) u_sequencer (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (sequencer_d),
      .q       (sequencer_q),
      .mismatch(upset_corrected)
  );

  assign state_q         = sequencer_q.state;
  assign cmd_q           = sequencer_q.cmd;
  assign row_q           = sequencer_q.row;
  assign epoch_q         = sequencer_q.epoch;
  assign wdata_q         = sequencer_q.wdata;
  assign copy_q          = sequencer_q.copy;
  assign target_q        = sequencer_q.target;
  assign pending_q       = sequencer_q.pending;
  assign req_q           = sequencer_q.req;
  assign done_q          = sequencer_q.done;
  assign corrected_q     = sequencer_q.corrected;
  assign uncorrectable_q = sequencer_q.uncorrectable;
  assign rejected_q      = sequencer_q.rejected;
  assign finish_q        = sequencer_q.finish;
  assign clone_seen_q    = sequencer_q.clone_seen;
  assign rdata_q         = sequencer_q.rdata;
  assign rdata_load_q    = sequencer_q.rdata_load;

  // ---------------------------------------------------------------------------
  // Clone walk end
  // ---------------------------------------------------------------------------

  assign clone_finish    = clone_seen_q && !clone_active;

  assign busy            = (state_q != TABLE_IDLE);
  assign done            = done_q;
  assign corrected       = corrected_q;
  assign uncorrectable   = uncorrectable_q;
  assign rejected        = rejected_q;
  assign rdata           = rdata_q;
  assign rdata_load      = rdata_load_q;
  assign finish          = finish_q;

endmodule
