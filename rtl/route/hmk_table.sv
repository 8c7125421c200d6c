// =============================================================================
// hmk_table.sv
// Two-bank route table copy for eight ports
// =============================================================================

// GROUP names the copy in the hierarchy and in checker messages
/* verilator lint_off UNUSEDPARAM */
module hmk_table #(
    parameter int unsigned GROUP = 0
) (
    /* verilator lint_on UNUSEDPARAM */
    input  logic                          clk,
    input  logic                          rst_n,
           hmk_lookup_if.table_side       lookup[hmk_pkg::GROUP_SIZE],
           hmk_table_access_if.table_side access,
           hmk_cfg_if.unit                cfg,
    output hmk_pkg::table_events_t        events
);

  import hmk_pkg::*;

  localparam int unsigned BANKS = 2;
  localparam int unsigned HALVES = 2;
  localparam int unsigned PORT_INDEX_W = $clog2(GROUP_SIZE);
  localparam int unsigned ROW_BITS = $bits(table_row_t);
  localparam int unsigned WORD_BITS = $bits(entry_word_t);
  localparam bit HAS_RANGE = TABLE_ROWS < (1 << DEST_W);
  localparam logic [BANK_ROW_W-1:0] LAST_BANK_ROW = '1;

  // The commands are rebuilt from their declared values, because one lint
  // tool cannot name an enum constant of an interface through a port.
  typedef access.table_cmd_e command_e;

  localparam command_e COMMAND_WRITE = command_e'(1);
  localparam command_e COMMAND_CLONE = command_e'(2);

  typedef enum logic [2:0] {
    MAINT_IDLE,
    MAINT_READ,
    MAINT_WAIT,
    MAINT_DECODE,
    MAINT_WRITE
  } maint_state_e;

  typedef enum logic [1:0] {
    OP_SCRUB,
    OP_CLONE,
    OP_READ,
    OP_WRITE
  } maint_op_e;

  // ---------------------------------------------------------------------------
  // Port requests
  // ---------------------------------------------------------------------------

  logic           [GROUP_SIZE-1:0]             port_req;
  logic           [GROUP_SIZE-1:0][DEST_W-1:0] port_dest;
  logic           [GROUP_SIZE-1:0]             port_epoch;
  logic           [GROUP_SIZE-1:0][  VC_W-1:0] port_vc;
  logic           [GROUP_SIZE-1:0]             port_gnt;
  logic           [GROUP_SIZE-1:0]             granted_q;

  logic           [GROUP_SIZE-1:0]             port_rsp_valid;
  logic           [GROUP_SIZE-1:0]             port_rsp_cancel;
  logic           [GROUP_SIZE-1:0][  VC_W-1:0] port_rsp_vc;
  lookup_status_e [GROUP_SIZE-1:0]             port_rsp_status;
  route_entry_t   [GROUP_SIZE-1:0]             port_rsp_entry;

  for (genvar p = 0; p < GROUP_SIZE; p++) begin : g_port
    assign port_req[p]          = lookup[p].req;
    assign port_dest[p]         = lookup[p].dest;
    assign port_epoch[p]        = lookup[p].epoch;
    assign port_vc[p]           = lookup[p].vc;
    assign lookup[p].gnt        = port_gnt[p];
    assign lookup[p].rsp_valid  = port_rsp_valid[p];
    assign lookup[p].rsp_cancel = port_rsp_cancel[p];
    assign lookup[p].rsp_vc     = port_rsp_vc[p];
    assign lookup[p].rsp_status = port_rsp_status[p];
    assign lookup[p].rsp_entry  = port_rsp_entry[p];
  end

  // A port is not granted in the cycle after a grant. Its response slot in
  // that cycle is then free for a corrected response, which always follows
  // the cancelled one by exactly one cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      granted_q <= '0;
    end else begin
      granted_q <= port_gnt;
    end
  end

  // ---------------------------------------------------------------------------
  // Management command
  // ---------------------------------------------------------------------------

  logic                                                command_valid_q;
  command_e                                            command_q;
  logic         [ROW_W-1:0]                            command_row_q;
  logic                                                command_epoch_q;
  route_entry_t                                        command_wdata_q;
  logic                                                accept;
  logic                                                accept_in_range;
  logic                                                done_q;
  route_entry_t                                        rdata_q;
  logic                                                rdata_corrected_q;
  logic                                                rdata_uncorrectable_q;
  logic         [BANKS-1:0]                            bank_command_done;
  logic         [BANKS-1:0]                            bank_read_done;
  logic         [BANKS-1:0][HALVES-1:0][WORD_BITS-1:0] bank_half_raw;
  route_entry_t [BANKS-1:0][HALVES-1:0]                bank_half_corrected;
  logic         [BANKS-1:0][HALVES-1:0]                bank_half_single;
  logic         [BANKS-1:0][HALVES-1:0]                bank_half_double;

  assign accept = access.req && !command_valid_q;

  if (HAS_RANGE) begin : g_access_range
    assign accept_in_range = access.row < DEST_W'(TABLE_ROWS);
  end else begin : g_access_full
    assign accept_in_range = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      command_valid_q <= 1'b0;
      done_q          <= 1'b0;
    end else begin
      done_q <= (accept && (access.cmd == COMMAND_CLONE || !accept_in_range))
          || (|bank_command_done);
      if (accept && access.cmd != COMMAND_CLONE && accept_in_range) begin
        command_valid_q <= 1'b1;
      end else if (|bank_command_done) begin
        command_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      command_q       <= access.cmd;
      command_row_q   <= ROW_W'(access.row);
      command_epoch_q <= access.epoch;
      command_wdata_q <= access.wdata;
    end
  end

  // Read data is held until the next read completes, so copies that finish
  // at different cycles can be sampled together.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rdata_q               <= '0;
      rdata_corrected_q     <= 1'b0;
      rdata_uncorrectable_q <= 1'b0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (bank_read_done[b]) begin
          rdata_q               <= bank_half_corrected[b][command_epoch_q];
          rdata_corrected_q     <= bank_half_single[b][command_epoch_q];
          rdata_uncorrectable_q <= bank_half_double[b][command_epoch_q];
        end
      end
    end
  end

  assign access.busy                = command_valid_q;
  assign access.done                = done_q;
  assign access.rdata               = rdata_q;
  assign access.rdata_corrected     = rdata_corrected_q;
  assign access.rdata_uncorrectable = rdata_uncorrectable_q;

  // ---------------------------------------------------------------------------
  // Clone walk
  // ---------------------------------------------------------------------------

  logic [BANKS-1:0]                 clone_bank_q;
  logic [BANKS-1:0][BANK_ROW_W-1:0] clone_row_q;
  logic                             clone_target_q;
  logic [BANKS-1:0]                 clone_step;
  logic [BANKS-1:0]                 clone_finish;
  logic                             clone_start;

  assign clone_start = accept && access.cmd == COMMAND_CLONE && !(|clone_bank_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clone_bank_q   <= '0;
      clone_row_q    <= '0;
      clone_target_q <= 1'b0;
    end else if (clone_start) begin
      clone_bank_q   <= '1;
      clone_row_q    <= '0;
      clone_target_q <= !cfg.cfg.active_epoch;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (clone_step[b]) begin
          clone_row_q[b] <= clone_row_q[b] + 1'b1;
        end
        if (clone_finish[b]) begin
          clone_bank_q[b] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      clone_finish[b] = clone_step[b] && clone_row_q[b] == LAST_BANK_ROW;
    end
  end

  assign access.clone_active = |clone_bank_q;

  // ---------------------------------------------------------------------------
  // Scrub schedule
  // ---------------------------------------------------------------------------

  logic                 scrub_pending_q;
  logic [    ROW_W-1:0] scrub_row_q;
  logic [TIMEOUT_W-1:0] scrub_timer_q;
  logic [    BANKS-1:0] scrub_finish;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_pending_q <= 1'b0;
      scrub_row_q     <= '0;
      scrub_timer_q   <= '0;
    end else begin
      if (|scrub_finish) begin
        scrub_pending_q <= 1'b0;
        scrub_row_q     <= scrub_row_q + 1'b1;
      end else if (!scrub_pending_q && cfg.cfg.scrub_interval != '0) begin
        if (scrub_timer_q + 1'b1 >= cfg.cfg.scrub_interval) begin
          scrub_pending_q <= 1'b1;
          scrub_timer_q   <= '0;
        end else begin
          scrub_timer_q <= scrub_timer_q + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------

  logic           [BANKS-1:0]                   s4_valid_q;
  logic           [BANKS-1:0][PORT_INDEX_W-1:0] s4_port_q;
  logic           [BANKS-1:0][        VC_W-1:0] s4_vc_q;
  logic           [BANKS-1:0]                   s4_cancel;
  lookup_status_e [BANKS-1:0]                   s4_status;
  route_entry_t   [BANKS-1:0]                   s4_entry;
  logic           [BANKS-1:0]                   s4_corrected;
  logic           [BANKS-1:0]                   s5_valid_q;
  logic           [BANKS-1:0][PORT_INDEX_W-1:0] s5_port_q;
  logic           [BANKS-1:0][        VC_W-1:0] s5_vc_q;
  lookup_status_e [BANKS-1:0]                   s5_status_q;
  route_entry_t   [BANKS-1:0]                   s5_entry_q;
  logic           [BANKS-1:0][  GROUP_SIZE-1:0] bank_gnt;
  logic           [BANKS-1:0]                   scrub_corrected;
  logic           [BANKS-1:0]                   scrub_uncorrectable;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank

    // -------------------------------------------------------------------------
    // Lookup arbitration
    // -------------------------------------------------------------------------

    logic [  GROUP_SIZE-1:0] bank_req;
    logic [  GROUP_SIZE-1:0] control_req;
    logic [  GROUP_SIZE-1:0] arb_req;
    logic                    force_maint;
    logic                    lookup_grant;
    logic [PORT_INDEX_W-1:0] winner;
    // Bit 0 of the destination picks the bank, which the grant already implies
    /* verilator lint_off UNUSEDSIGNAL */
    logic [      DEST_W-1:0] winner_dest;
    /* verilator lint_on UNUSEDSIGNAL */
    logic                    winner_range;

    always_comb begin
      for (int p = 0; p < GROUP_SIZE; p++) begin
        bank_req[p]    = port_req[p] && !granted_q[p] && (port_dest[p][0] == 1'(b));
        control_req[p] = bank_req[p] && (port_vc[p] == VC_W'(VC_CONTROL));
      end
    end

    assign arb_req = force_maint ? '0 : ((|control_req) ? control_req : bank_req);

    hmk_rr_arb #(
        .N(GROUP_SIZE)
    ) u_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (arb_req),
        .advance(1'b1),
        .gnt    (bank_gnt[b])
    );

    always_comb begin
      winner = '0;
      for (int p = 0; p < GROUP_SIZE; p++) begin
        if (bank_gnt[b][p]) begin
          winner = PORT_INDEX_W'(p);
        end
      end
    end

    assign lookup_grant = |bank_gnt[b];
    assign winner_dest  = port_dest[winner];

    if (HAS_RANGE) begin : g_range
      assign winner_range = winner_dest >= DEST_W'(TABLE_ROWS);
    end else begin : g_no_range
      assign winner_range = 1'b0;
    end

    // -------------------------------------------------------------------------
    // RAM
    // -------------------------------------------------------------------------

    logic                        ram_en;
    logic                        ram_we;
    logic       [BANK_ROW_W-1:0] ram_addr;
    table_row_t                  ram_wdata;
    table_row_t                  ram_rdata;
    logic                        maint_read;
    logic                        maint_write;
    logic       [BANK_ROW_W-1:0] maint_addr;
    logic                        read_q;
    table_row_t                  row_q;

    assign ram_en   = (lookup_grant && !winner_range) || maint_read || maint_write;
    assign ram_we   = maint_write;
    assign ram_addr = lookup_grant ? winner_dest[ROW_W-1:1] : maint_addr;

    hmk_ram_1rw #(
        .WIDTH(ROW_BITS),
        .DEPTH(BANK_ROWS)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en),
        .we   (ram_we),
        .addr (ram_addr),
        .wdata(ram_wdata),
        .rdata(ram_rdata)
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_q <= 1'b0;
      end else begin
        read_q <= ram_en && !ram_we;
      end
    end

    always_ff @(posedge clk) begin
      if (read_q) begin
        row_q <= ram_rdata;
      end
    end

    // -------------------------------------------------------------------------
    // Lookup pipeline
    // -------------------------------------------------------------------------

    logic                    s3_valid_q;
    logic [PORT_INDEX_W-1:0] s3_port_q;
    logic [        VC_W-1:0] s3_vc_q;
    logic                    s3_epoch_q;
    logic                    s3_range_q;
    logic                    s4_epoch_q;
    logic                    s4_range_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        s3_valid_q    <= 1'b0;
        s4_valid_q[b] <= 1'b0;
        s5_valid_q[b] <= 1'b0;
      end else begin
        s3_valid_q    <= lookup_grant;
        s4_valid_q[b] <= s3_valid_q;
        s5_valid_q[b] <= s4_valid_q[b] && s4_cancel[b];
      end
    end

    always_ff @(posedge clk) begin
      s3_port_q <= winner;
      s3_vc_q <= port_vc[winner];
      s3_epoch_q <= port_epoch[winner];
      s3_range_q <= winner_range;
      s4_port_q[b] <= s3_port_q;
      s4_vc_q[b] <= s3_vc_q;
      s4_epoch_q <= s3_epoch_q;
      s4_range_q <= s3_range_q;
      s5_port_q[b] <= s4_port_q[b];
      s5_vc_q[b] <= s4_vc_q[b];
      s5_entry_q[b] <= bank_half_corrected[b][s4_epoch_q];
      s5_status_q[b] <= bank_half_double[b][s4_epoch_q] ? LOOKUP_UNCORRECT
          : (bank_half_corrected[b][s4_epoch_q].valid ? LOOKUP_OK : LOOKUP_INVALID);
    end

    // -------------------------------------------------------------------------
    // Row check
    // -------------------------------------------------------------------------

    logic [HALVES-1:0] half_error;

    for (genvar h = 0; h < HALVES; h++) begin : g_half
      entry_word_t                     word;
      logic        [ENTRY_CHECK_W-1:0] syndrome;

      assign word = (h == 0) ? row_q.epoch0 : row_q.epoch1;
      assign bank_half_raw[b][h] = word;

      hmk_secded_dec #(
          .DATA_W (ENTRY_W),
          .CHECK_W(ENTRY_CHECK_W)
      ) u_dec (
          .data          (word.entry),
          .check         (word.check),
          .syndrome      (syndrome),
          .single_error  (bank_half_single[b][h]),
          .double_error  (bank_half_double[b][h]),
          .data_corrected(bank_half_corrected[b][h])
      );

      assign half_error[h] = |syndrome;
    end

    // The row goes out as read, and a non-zero syndrome cancels it
    always_comb begin
      route_entry_t selected;
      selected        = s4_epoch_q ? row_q.epoch1.entry : row_q.epoch0.entry;
      s4_entry[b]     = selected;
      s4_cancel[b]    = !s4_range_q && half_error[s4_epoch_q];
      s4_corrected[b] = s4_valid_q[b] && s4_cancel[b] && bank_half_single[b][s4_epoch_q];
      if (s4_range_q) begin
        s4_status[b] = LOOKUP_RANGE;
      end else if (!selected.valid) begin
        s4_status[b] = LOOKUP_INVALID;
      end else begin
        s4_status[b] = LOOKUP_OK;
      end
    end

    // -------------------------------------------------------------------------
    // Maintenance engine
    // -------------------------------------------------------------------------

    maint_state_e                                 state_q;
    maint_op_e                                    op_q;
    logic         [BANK_ROW_W-1:0]                op_row_q;
    logic                                         op_epoch_q;
    logic         [           7:0]                wait_q;
    logic                                         command_here;
    logic                                         command_blocked;
    logic                                         scrub_here;
    logic                                         start;
    maint_op_e                                    start_op;
    logic         [BANK_ROW_W-1:0]                start_row;
    logic                                         wants;
    logic                                         granted;
    logic         [    HALVES-1:0]                held_double_q;
    route_entry_t [    HALVES-1:0]                held_corrected_q;
    logic         [    HALVES-1:0][WORD_BITS-1:0] held_raw_q;

    // Management reads and writes wait until the whole clone walk has
    // finished, so the walk never overwrites a newly written entry.
    assign command_blocked = |clone_bank_q;
    assign command_here = command_valid_q && command_row_q[0] == 1'(b) && !command_blocked;
    assign scrub_here = scrub_pending_q && scrub_row_q[0] == 1'(b);

    always_comb begin
      start     = 1'b0;
      start_op  = OP_SCRUB;
      start_row = '0;
      if (state_q == MAINT_IDLE) begin
        if (command_here) begin
          start     = 1'b1;
          start_op  = (command_q == COMMAND_WRITE) ? OP_WRITE : OP_READ;
          start_row = command_row_q[ROW_W-1:1];
        end else if (scrub_here) begin
          start     = 1'b1;
          start_op  = OP_SCRUB;
          start_row = scrub_row_q[ROW_W-1:1];
        end else if (clone_bank_q[b]) begin
          start     = 1'b1;
          start_op  = OP_CLONE;
          start_row = clone_row_q[b];
        end
      end
    end

    assign wants       = start || state_q == MAINT_READ || state_q == MAINT_WRITE;
    assign force_maint = wants && (wait_q >= cfg.cfg.maint_wait);
    assign granted     = wants && !lookup_grant;
    assign maint_read  = granted && state_q != MAINT_WRITE;
    assign maint_write = granted && state_q == MAINT_WRITE;
    assign maint_addr  = (state_q == MAINT_IDLE) ? start_row : op_row_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        state_q <= MAINT_IDLE;
        wait_q  <= '0;
      end else begin
        if (granted || !wants) begin
          wait_q <= '0;
        end else if (wait_q != '1) begin
          wait_q <= wait_q + 1'b1;
        end
        case (state_q)
          MAINT_IDLE: begin
            if (start) begin
              state_q <= granted ? MAINT_WAIT : MAINT_READ;
            end
          end
          MAINT_READ: begin
            if (granted) begin
              state_q <= MAINT_WAIT;
            end
          end
          MAINT_WAIT: begin
            state_q <= MAINT_DECODE;
          end
          MAINT_DECODE: begin
            if (op_q == OP_READ || (op_q == OP_SCRUB && !(|bank_half_single[b]))) begin
              state_q <= MAINT_IDLE;
            end else begin
              state_q <= MAINT_WRITE;
            end
          end
          MAINT_WRITE: begin
            if (granted) begin
              state_q <= MAINT_IDLE;
            end
          end
          default: begin
            state_q <= MAINT_IDLE;
          end
        endcase
      end
    end

    always_ff @(posedge clk) begin
      if (start) begin
        op_q       <= start_op;
        op_row_q   <= start_row;
        op_epoch_q <= command_epoch_q;
      end
      if (state_q == MAINT_DECODE) begin
        held_double_q    <= bank_half_double[b];
        held_corrected_q <= bank_half_corrected[b];
        held_raw_q       <= bank_half_raw[b];
      end
    end

    // -------------------------------------------------------------------------
    // Write-back row
    // -------------------------------------------------------------------------

    // A half with a double error is written back as read, so it stays
    // detectable instead of being re-encoded around wrong data.
    entry_word_t [HALVES-1:0] write_word;

    for (genvar h = 0; h < HALVES; h++) begin : g_write
      logic                             overwrite;
      logic                             source;
      route_entry_t                     data;
      logic         [ENTRY_CHECK_W-1:0] check;
      logic                             keep_raw;

      assign overwrite = op_q == OP_WRITE && op_epoch_q == 1'(h);
      assign source = (op_q == OP_CLONE && clone_target_q == 1'(h)) ? !1'(h) : 1'(h);
      assign data = overwrite ? command_wdata_q : held_corrected_q[source];
      assign keep_raw = !overwrite && held_double_q[source];

      hmk_secded_enc #(
          .DATA_W (ENTRY_W),
          .CHECK_W(ENTRY_CHECK_W)
      ) u_enc (
          .data (data),
          .check(check)
      );

      assign write_word[h] = keep_raw ? entry_word_t'(held_raw_q[source]) : {check, data};
    end

    assign ram_wdata = '{epoch1: write_word[1], epoch0: write_word[0]};

    // -------------------------------------------------------------------------
    // Completion
    // -------------------------------------------------------------------------

    assign bank_read_done[b] = state_q == MAINT_DECODE && op_q == OP_READ;
    assign bank_command_done[b] = bank_read_done[b] || (maint_write && op_q == OP_WRITE);
    assign clone_step[b] = maint_write && op_q == OP_CLONE;
    assign scrub_finish[b] = op_q == OP_SCRUB
        && ((state_q == MAINT_DECODE && !(|bank_half_single[b])) || maint_write);
    assign scrub_corrected[b] = state_q == MAINT_DECODE && op_q == OP_SCRUB
        && (|bank_half_single[b]);
    assign scrub_uncorrectable[b] = state_q == MAINT_DECODE && op_q == OP_SCRUB
        && (|bank_half_double[b]);

  end

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------

  // A port gets at most one response per cycle, because it is granted at
  // most once per cycle and never in two consecutive cycles.
  always_comb begin
    port_gnt        = bank_gnt[0] | bank_gnt[1];
    port_rsp_valid  = '0;
    port_rsp_cancel = '0;
    port_rsp_vc     = '0;
    port_rsp_entry  = '0;
    for (int p = 0; p < GROUP_SIZE; p++) begin
      port_rsp_status[p] = LOOKUP_OK;
    end
    for (int b = 0; b < BANKS; b++) begin
      if (s4_valid_q[b]) begin
        port_rsp_valid[s4_port_q[b]]  = 1'b1;
        port_rsp_cancel[s4_port_q[b]] = s4_cancel[b];
        port_rsp_vc[s4_port_q[b]]     = s4_vc_q[b];
        port_rsp_status[s4_port_q[b]] = s4_status[b];
        port_rsp_entry[s4_port_q[b]]  = s4_entry[b];
      end
      if (s5_valid_q[b]) begin
        port_rsp_valid[s5_port_q[b]]  = 1'b1;
        port_rsp_cancel[s5_port_q[b]] = 1'b0;
        port_rsp_vc[s5_port_q[b]]     = s5_vc_q[b];
        port_rsp_status[s5_port_q[b]] = s5_status_q[b];
        port_rsp_entry[s5_port_q[b]]  = s5_entry_q[b];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------

  // Both banks can correct a lookup in one cycle, so the extra pulses wait
  // in a backlog counter. It saturates, which only matters when both banks
  // correct in most cycles for thousands of cycles.
  localparam int unsigned BACKLOG_W = 12;
  localparam logic [BACKLOG_W-1:0] BACKLOG_MAX = '1;

  logic [BACKLOG_W-1:0] corrected_pending_q;
  logic [  BACKLOG_W:0] corrected_total;

  assign corrected_total = (BACKLOG_W + 1)'(corrected_pending_q) + (BACKLOG_W + 1)'(s4_corrected[0])
      + (BACKLOG_W + 1)'(s4_corrected[1]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corrected_pending_q <= '0;
      events              <= '0;
    end else begin
      if (corrected_total == '0) begin
        corrected_pending_q <= '0;
      end else if (corrected_total - 1'b1 > (BACKLOG_W + 1)'(BACKLOG_MAX)) begin
        corrected_pending_q <= BACKLOG_MAX;
      end else begin
        corrected_pending_q <= BACKLOG_W'(corrected_total - 1'b1);
      end
      events.lookup_corrected    <= corrected_total != '0;
      events.scrub_corrected     <= |scrub_corrected;
      events.scrub_uncorrectable <= |scrub_uncorrectable;
      events.clone_done          <= (|clone_bank_q) && (clone_bank_q & ~clone_finish) == '0;
    end
  end

endmodule
