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
           hmk_lookup_if.table_side       lookup         [hmk_pkg::GROUP_SIZE],
           hmk_table_access_if.table_side access,
           hmk_cfg_if.unit                cfg,
    output hmk_pkg::table_events_t        events,
    output logic                          upset_corrected
);

  import hmk_pkg::*;

  localparam int unsigned BANKS = 2;
  localparam int unsigned HALVES = 2;
  localparam int unsigned PORT_INDEX_W = $clog2(GROUP_SIZE);
  localparam int unsigned ROW_BITS = $bits(table_row_t);
  localparam bit HAS_RANGE = TABLE_ROWS < (1 << DEST_W);
  localparam logic [BANK_ROW_W-1:0] LAST_BANK_ROW = '1;

  // Both banks can correct a lookup in one cycle, so the extra pulses wait
  // in a backlog counter. It saturates, which only matters when both banks
  // correct in most cycles for thousands of cycles.
  localparam int unsigned BACKLOG_W = 12;
  localparam logic [BACKLOG_W-1:0] BACKLOG_MAX = '1;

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

  typedef struct packed {
    logic [GROUP_SIZE-1:0]            granted;
    logic                             command_valid;
    command_e                         command;
    logic [ROW_W-1:0]                 command_row;
    logic                             command_epoch;
    route_entry_t                     command_wdata;
    logic                             done;
    route_entry_t                     rdata;
    logic                             rdata_corrected;
    logic                             rdata_uncorrectable;
    logic [BANKS-1:0]                 clone_bank;
    logic [BANKS-1:0][BANK_ROW_W-1:0] clone_row;
    logic                             clone_target;
    logic                             scrub_pending;
    logic [ROW_W-1:0]                 scrub_row;
    logic [TIMEOUT_W-1:0]             scrub_timer;
  } control_t;

  // Lookup pipeline and maintenance engine of one bank
  typedef struct packed {
    logic                    read;
    logic                    s3_valid;
    logic [PORT_INDEX_W-1:0] s3_port;
    logic [VC_W-1:0]         s3_vc;
    logic                    s3_epoch;
    logic                    s3_range;
    logic                    s4_valid;
    logic [PORT_INDEX_W-1:0] s4_port;
    logic [VC_W-1:0]         s4_vc;
    logic                    s4_epoch;
    logic                    s4_range;
    logic                    s5_valid;
    logic [PORT_INDEX_W-1:0] s5_port;
    logic [VC_W-1:0]         s5_vc;
    lookup_status_e          s5_status;
    route_entry_t            s5_entry;
    maint_state_e            state;
    maint_op_e               op;
    logic [BANK_ROW_W-1:0]   op_row;
    logic                    op_epoch;
    logic [7:0]              wait_count;
  } bank_state_t;

  typedef struct packed {
    logic [BACKLOG_W-1:0] corrected_pending;
    table_events_t        events;
  } event_state_t;

  control_t                                    control_q;
  control_t                                    control_d;
  logic                                        control_mismatch;
  logic           [     BANKS-1:0]             bank_mismatch;
  logic                                        event_mismatch;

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
  assign control_d.granted = port_gnt;
  assign granted_q         = control_q.granted;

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
  route_entry_t [BANKS-1:0][HALVES-1:0]                bank_half_corrected;
  logic         [BANKS-1:0][HALVES-1:0]                bank_half_single;
  logic         [BANKS-1:0][HALVES-1:0]                bank_half_double;

  assign accept = access.req && !command_valid_q;

  if (HAS_RANGE) begin : g_access_range
    assign accept_in_range = access.row < DEST_W'(TABLE_ROWS);
  end else begin : g_access_full
    assign accept_in_range = 1'b1;
  end

  assign command_valid_q       = control_q.command_valid;
  assign command_q             = control_q.command;
  assign command_row_q         = control_q.command_row;
  assign command_epoch_q       = control_q.command_epoch;
  assign command_wdata_q       = control_q.command_wdata;
  assign done_q                = control_q.done;
  assign rdata_q               = control_q.rdata;
  assign rdata_corrected_q     = control_q.rdata_corrected;
  assign rdata_uncorrectable_q = control_q.rdata_uncorrectable;

  // Read data is held until the next read completes, so copies that finish
  // at different cycles can be sampled together.
  always_comb begin
    control_d.done = (accept && (access.cmd == COMMAND_CLONE || !accept_in_range))
        || (|bank_command_done);

    control_d.command_valid = command_valid_q;
    if (accept && access.cmd != COMMAND_CLONE && accept_in_range) begin
      control_d.command_valid = 1'b1;
    end else if (|bank_command_done) begin
      control_d.command_valid = 1'b0;
    end

    control_d.command       = command_q;
    control_d.command_row   = command_row_q;
    control_d.command_epoch = command_epoch_q;
    control_d.command_wdata = command_wdata_q;
    if (accept) begin
      control_d.command       = access.cmd;
      control_d.command_row   = ROW_W'(access.row);
      control_d.command_epoch = access.epoch;
      control_d.command_wdata = access.wdata;
    end

    control_d.rdata               = rdata_q;
    control_d.rdata_corrected     = rdata_corrected_q;
    control_d.rdata_uncorrectable = rdata_uncorrectable_q;
    for (int b = 0; b < BANKS; b++) begin
      if (bank_read_done[b]) begin
        control_d.rdata               = bank_half_corrected[b][command_epoch_q];
        control_d.rdata_corrected     = bank_half_single[b][command_epoch_q];
        control_d.rdata_uncorrectable = bank_half_double[b][command_epoch_q];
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

  assign clone_bank_q   = control_q.clone_bank;
  assign clone_row_q    = control_q.clone_row;
  assign clone_target_q = control_q.clone_target;

  always_comb begin
    control_d.clone_bank   = clone_bank_q;
    control_d.clone_row    = clone_row_q;
    control_d.clone_target = clone_target_q;
    if (clone_start) begin
      control_d.clone_bank   = '1;
      control_d.clone_row    = '0;
      control_d.clone_target = !cfg.cfg.active_epoch;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (clone_step[b]) begin
          control_d.clone_row[b] = clone_row_q[b] + 1'b1;
        end
        if (clone_finish[b]) begin
          control_d.clone_bank[b] = 1'b0;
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

  assign scrub_pending_q = control_q.scrub_pending;
  assign scrub_row_q     = control_q.scrub_row;
  assign scrub_timer_q   = control_q.scrub_timer;

  always_comb begin
    control_d.scrub_pending = scrub_pending_q;
    control_d.scrub_row     = scrub_row_q;
    control_d.scrub_timer   = scrub_timer_q;
    if (|scrub_finish) begin
      control_d.scrub_pending = 1'b0;
      control_d.scrub_row     = scrub_row_q + 1'b1;
    end else if (!scrub_pending_q && cfg.cfg.scrub_interval != '0) begin
      if (scrub_timer_q + 1'b1 >= cfg.cfg.scrub_interval) begin
        control_d.scrub_pending = 1'b1;
        control_d.scrub_timer   = '0;
      end else begin
        control_d.scrub_timer = scrub_timer_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Voted control state
  // ---------------------------------------------------------------------------

  hmk_tmr_reg #(
      .WIDTH      ($bits(control_t)),
      .RESET_VALUE('0)
  ) u_control (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (control_d),
      .q       (control_q),
      .mismatch(control_mismatch)
  );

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

    logic                         ram_en;
    logic                         ram_we;
    logic        [BANK_ROW_W-1:0] ram_addr;
    table_row_t                   ram_wdata;
    table_row_t                   ram_rdata;
    logic                         maint_read;
    logic                         maint_write;
    logic        [BANK_ROW_W-1:0] maint_addr;
    logic                         read_q;
    table_row_t                   row_q;
    bank_state_t                  bank_q;
    bank_state_t                  bank_d;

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

    assign bank_d.read = ram_en && !ram_we;
    assign read_q      = bank_q.read;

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

    // A flipped tag would hand a valid response to the wrong port or VC, so
    // the tags travel in the voted bank record.
    assign bank_d.s3_valid = lookup_grant;
    assign bank_d.s3_port = winner;
    assign bank_d.s3_vc = port_vc[winner];
    assign bank_d.s3_epoch = port_epoch[winner];
    assign bank_d.s3_range = winner_range;
    assign bank_d.s4_valid = s3_valid_q;
    assign bank_d.s4_port = s3_port_q;
    assign bank_d.s4_vc = s3_vc_q;
    assign bank_d.s4_epoch = s3_epoch_q;
    assign bank_d.s4_range = s3_range_q;
    assign bank_d.s5_valid = s4_valid_q[b] && s4_cancel[b];
    assign bank_d.s5_port = s4_port_q[b];
    assign bank_d.s5_vc = s4_vc_q[b];
    assign bank_d.s5_entry = bank_half_corrected[b][s4_epoch_q];
    assign bank_d.s5_status = bank_half_double[b][s4_epoch_q] ? LOOKUP_UNCORRECT
        : (bank_half_corrected[b][s4_epoch_q].valid ? LOOKUP_OK : LOOKUP_INVALID);

    assign s3_valid_q = bank_q.s3_valid;
    assign s3_port_q = bank_q.s3_port;
    assign s3_vc_q = bank_q.s3_vc;
    assign s3_epoch_q = bank_q.s3_epoch;
    assign s3_range_q = bank_q.s3_range;
    assign s4_valid_q[b] = bank_q.s4_valid;
    assign s4_port_q[b] = bank_q.s4_port;
    assign s4_vc_q[b] = bank_q.s4_vc;
    assign s4_epoch_q = bank_q.s4_epoch;
    assign s4_range_q = bank_q.s4_range;
    assign s5_valid_q[b] = bank_q.s5_valid;
    assign s5_port_q[b] = bank_q.s5_port;
    assign s5_vc_q[b] = bank_q.s5_vc;
    assign s5_entry_q[b] = bank_q.s5_entry;
    assign s5_status_q[b] = bank_q.s5_status;

    logic [HALVES-1:0] half_error;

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

    assign state_q     = bank_q.state;
    assign op_q        = bank_q.op;
    assign op_row_q    = bank_q.op_row;
    assign op_epoch_q  = bank_q.op_epoch;
    assign wait_q      = bank_q.wait_count;

    always_comb begin
      bank_d.wait_count = wait_q;
      if (granted || !wants) begin
        bank_d.wait_count = '0;
      end else if (wait_q != '1) begin
        bank_d.wait_count = wait_q + 1'b1;
      end

      bank_d.state = state_q;
      case (state_q)
        MAINT_IDLE: begin
          if (start) begin
            bank_d.state = granted ? MAINT_WAIT : MAINT_READ;
          end
        end
        MAINT_READ: begin
          if (granted) begin
            bank_d.state = MAINT_WAIT;
          end
        end
        MAINT_WAIT: begin
          bank_d.state = MAINT_DECODE;
        end
        MAINT_DECODE: begin
          if (op_q == OP_READ || (op_q == OP_SCRUB && !(|bank_half_single[b]))) begin
            bank_d.state = MAINT_IDLE;
          end else begin
            bank_d.state = MAINT_WRITE;
          end
        end
        MAINT_WRITE: begin
          if (granted) begin
            bank_d.state = MAINT_IDLE;
          end
        end
        default: begin
          bank_d.state = MAINT_IDLE;
        end
      endcase

      bank_d.op       = op_q;
      bank_d.op_row   = op_row_q;
      bank_d.op_epoch = op_epoch_q;
      if (start) begin
        bank_d.op       = start_op;
        bank_d.op_row   = start_row;
        bank_d.op_epoch = command_epoch_q;
      end
    end

    hmk_tmr_reg #(
        .WIDTH      ($bits(bank_state_t)),
        .RESET_VALUE('0)
    ) u_state (
        .clk     (clk),
        .rst_n   (rst_n),
        .we      (1'b1),
        .d       (bank_d),
        .q       (bank_q),
        .mismatch(bank_mismatch[b])
    );

    // -------------------------------------------------------------------------
    // Row check and write-back coding
    // -------------------------------------------------------------------------

    logic              maint_decode;
    logic              maint_overwrite;
    logic              maint_clone;

    assign maint_decode    = state_q == MAINT_DECODE;
    assign maint_overwrite = op_q == OP_WRITE;
    assign maint_clone     = op_q == OP_CLONE;

    hmk_table_row u_row (
        .clk            (clk),
        .row            (row_q),
        .capture        (maint_decode),
        .overwrite      (maint_overwrite),
        .overwrite_epoch(op_epoch_q),
        .clone          (maint_clone),
        .clone_target   (clone_target_q),
        .wdata          (command_wdata_q),
        .half_corrected (bank_half_corrected[b]),
        .half_single    (bank_half_single[b]),
        .half_double    (bank_half_double[b]),
        .half_error     (half_error),
        .write_row      (ram_wdata)
    );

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

  event_state_t                 event_q;
  event_state_t                 event_d;
  logic         [BACKLOG_W-1:0] corrected_pending_q;
  logic         [  BACKLOG_W:0] corrected_total;

  assign corrected_total = (BACKLOG_W + 1)'(corrected_pending_q) + (BACKLOG_W + 1)'(s4_corrected[0])
      + (BACKLOG_W + 1)'(s4_corrected[1]);

  always_comb begin
    event_d = '0;
    if (corrected_total == '0) begin
      event_d.corrected_pending = '0;
    end else if (corrected_total - 1'b1 > (BACKLOG_W + 1)'(BACKLOG_MAX)) begin
      event_d.corrected_pending = BACKLOG_MAX;
    end else begin
      event_d.corrected_pending = BACKLOG_W'(corrected_total - 1'b1);
    end
    event_d.events.lookup_corrected    = corrected_total != '0;
    event_d.events.scrub_corrected     = |scrub_corrected;
    event_d.events.scrub_uncorrectable = |scrub_uncorrectable;
    event_d.events.clone_done          = (|clone_bank_q) && (clone_bank_q & ~clone_finish) == '0;
  end

  hmk_tmr_reg #(
      .WIDTH      ($bits(event_state_t)),
      .RESET_VALUE('0)
  ) u_events (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (event_d),
      .q       (event_q),
      .mismatch(event_mismatch)
  );

  assign corrected_pending_q = event_q.corrected_pending;
  assign events              = event_q.events;

  assign upset_corrected     = control_mismatch || (|bank_mismatch) || event_mismatch;

endmodule
