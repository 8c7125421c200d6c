// =============================================================================
// hmk_mgmt_table_model.sv
// Behavioral route table copy for management tests
// =============================================================================

module hmk_mgmt_table_model
  import hmk_pkg::*;
#(
    parameter int unsigned COPY         = 0,
    parameter int unsigned CLONE_CYCLES = 40
) (
    input  logic                          clk,
    input  logic                          rst_n,
           hmk_table_access_if.table_side access,
    output logic                          clone_done,
    output int unsigned                   protocol_errors
);

  // Rows whose reads report a corrected or an uncorrectable error
  localparam int unsigned CORRECTED_ROW = 3;
  localparam int unsigned UNCORRECTABLE_ROW = 5;

  route_entry_t              memory        [TABLE_ROWS][2];
  logic                      busy_q;
  int unsigned               delay_q;
  logic         [       1:0] cmd_q;
  logic         [DEST_W-1:0] row_q;
  logic                      epoch_q;
  route_entry_t              wdata_q;
  int unsigned               clone_q;
  logic                      clone_epoch_q;

  initial begin
    for (int r = 0; r < TABLE_ROWS; r++) begin
      for (int e = 0; e < 2; e++) begin
        memory[r][e] = route_entry_t'({$urandom(), $urandom(), $urandom()});
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_q                     <= 1'b0;
      delay_q                    <= 0;
      clone_q                    <= 0;
      clone_done                 <= 1'b0;
      access.done                <= 1'b0;
      access.rdata               <= '0;
      access.rdata_corrected     <= 1'b0;
      access.rdata_uncorrectable <= 1'b0;
      protocol_errors            <= 0;
    end else begin
      access.done <= 1'b0;
      clone_done  <= 1'b0;

      // Request only while idle, and the fields hold until done
      if (access.req && busy_q) protocol_errors <= protocol_errors + 1;
      if (busy_q && (access.row != row_q || access.epoch != epoch_q || 2'(access.cmd) != cmd_q
          || access.wdata != wdata_q)) begin
        protocol_errors <= protocol_errors + 1;
      end

      if (access.req && !busy_q) begin
        busy_q  <= 1'b1;
        delay_q <= 2 + COPY;
        cmd_q   <= 2'(access.cmd);
        row_q   <= access.row;
        epoch_q <= access.epoch;
        wdata_q <= access.wdata;
      end else if (busy_q && delay_q != 0) begin
        delay_q <= delay_q - 1;
      end else if (busy_q) begin
        busy_q      <= 1'b0;
        access.done <= 1'b1;
        unique case (cmd_q)
          2'd0: begin
            access.rdata               <= memory[row_q][epoch_q];
            access.rdata_corrected     <= (row_q == DEST_W'(CORRECTED_ROW));
            access.rdata_uncorrectable <= (row_q == DEST_W'(UNCORRECTABLE_ROW));
          end
          2'd1: memory[row_q][epoch_q] <= wdata_q;
          default: begin
            clone_q       <= CLONE_CYCLES;
            clone_epoch_q <= epoch_q;
          end
        endcase
      end

      // Clone walk copies the other half into the named half
      if (clone_q == 1) begin
        for (int r = 0; r < TABLE_ROWS; r++) memory[r][clone_epoch_q] <= memory[r][!clone_epoch_q];
        clone_done <= 1'b1;
      end
      if (clone_q != 0) clone_q <= clone_q - 1;
    end
  end

  assign access.busy         = busy_q;
  assign access.clone_active = (clone_q != 0);

endmodule
