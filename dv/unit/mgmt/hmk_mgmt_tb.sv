// =============================================================================
// hmk_mgmt_tb.sv
// Unit testbench for hmk_mgmt with hmk_fault
// =============================================================================

module hmk_mgmt_tb;
  import hmk_pkg::*;

  localparam int unsigned P = NUM_PORTS;
  localparam int unsigned G = NUM_GROUPS;
  localparam int unsigned WATCHDOG_CYCLES = 300000;
  localparam int unsigned WAIT_STATES = 4;
  localparam int unsigned RESTART_CYCLES = 16;

  // Register map, typed in from the register map document
  localparam logic [15:0] A_ID = 16'h0000;
  localparam logic [15:0] A_VERSION = 16'h0004;
  localparam logic [15:0] A_BUILD = 16'h0008;
  localparam logic [15:0] A_IRQ_STATUS = 16'h0010;
  localparam logic [15:0] A_IRQ_ENABLE = 16'h0014;
  localparam logic [15:0] A_VOTE_CORRECTED = 16'h0018;
  localparam logic [15:0] A_INBAND_STATUS = 16'h0020;
  localparam logic [15:0] A_INBAND_REQUESTS = 16'h0024;
  localparam logic [15:0] A_INBAND_DISCARDS = 16'h0028;
  localparam logic [15:0] A_PORT_ENABLE = 16'h0100;
  localparam logic [15:0] A_EDGE_PORT = 16'h0104;
  localparam logic [15:0] A_PACKET_TIMEOUT = 16'h0108;
  localparam logic [15:0] A_HEARTBEAT_PERIOD = 16'h010C;
  localparam logic [15:0] A_ESCAPE_WAIT = 16'h0110;
  localparam logic [15:0] A_COST_SHIFT = 16'h0114;
  localparam logic [15:0] A_NONMINIMAL_BIAS = 16'h0118;
  localparam logic [15:0] A_SCRUB_INTERVAL = 16'h011C;
  localparam logic [15:0] A_MAINT_WAIT = 16'h0120;
  localparam logic [15:0] A_ACTIVE_EPOCH = 16'h0124;
  localparam logic [15:0] A_VC0_HOLD = 16'h0128;
  localparam logic [15:0] A_LINK_GROUP = 16'h0180;
  localparam logic [15:0] A_TABLE_ROW = 16'h0200;
  localparam logic [15:0] A_TABLE_ENTRY = 16'h0204;
  localparam logic [15:0] A_TABLE_MINIMAL = 16'h0208;
  localparam logic [15:0] A_TABLE_NONMINIMAL = 16'h020C;
  localparam logic [15:0] A_TABLE_CMD = 16'h0210;
  localparam logic [15:0] A_TABLE_STATUS = 16'h0214;
  localparam logic [15:0] A_TABLE_COUNTERS = 16'h0280;
  localparam logic [15:0] A_EPOCH_COUNTERS = 16'h0300;
  localparam logic [15:0] O_REPLAY_UNKNOWN = 16'h0078;
  localparam logic [15:0] O_REPLAY_UNRESOLVED = 16'h007C;
  localparam logic [15:0] A_PORT_BASE = 16'h1000;
  localparam int unsigned PORT_STRIDE = 128;
  localparam logic [15:0] O_PORT_CTRL = 16'h00;
  localparam logic [15:0] O_PORT_STATUS = 16'h04;
  localparam logic [15:0] O_FIRST_COUNTER = 16'h08;
  localparam logic [15:0] O_LAST_COUNTER = 16'h74;

  localparam int unsigned IRQ_LINK_DEATH = 0;
  localparam int unsigned IRQ_PORT_MASKED = 1;
  localparam int unsigned IRQ_FLUSH = 2;
  localparam int unsigned IRQ_UNCORRECTABLE = 3;
  localparam int unsigned IRQ_TRUNCATION = 4;
  localparam int unsigned IRQ_TABLE_DONE = 5;
  localparam int unsigned IRQ_CLONE_DONE = 6;

  localparam logic [31:0] PORT_MASK = (P == 32) ? 32'hFFFF_FFFF : ((32'd1 << P) - 1);
  localparam logic [31:0] PORT_FIELD = (32'd1 << PORT_W) - 1;

  typedef enum int {
    K_NONE,
    K_RO,
    K_RW,
    K_WO,
    K_W1C,
    K_RC,
    K_WRAP
  } access_e;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  logic                             clk;
  logic                             rst_n;
  logic                             apb_rst_n;
  logic                             psel;
  logic                             penable;
  logic                             pwrite;
  logic          [ 15:0]            paddr;
  logic          [ 31:0]            pwdata;
  logic          [ 31:0]            prdata;
  logic                             pready;
  logic                             pslverr;
  logic                             irq;

  link_events_t  [P-1:0]            link_events;
  inbuf_events_t [P-1:0]            inbuf_events;
  route_events_t [P-1:0]            route_events;
  outq_events_t  [P-1:0]            outq_events;
  table_events_t [G-1:0]            table_events;
  table_events_t [G-1:0]            dut_table_events;

  logic                             cfg_we;
  cfg_t                             cfg_wmask;
  cfg_t                             cfg_wdata;
  logic          [P-1:0]            port_restart;
  logic          [P-1:0]            port_resolve;
  logic                             resolve_known;
  logic          [SEQ_W-1:0]        resolve_expected;
  int unsigned                      resolve_pulses[P];
  logic                             resolve_known_seen[P];
  logic          [SEQ_W-1:0]        resolve_expected_seen[P];
  logic          [WINDOW_GEN_W-1:0] resolve_generation;
  logic          [WINDOW_GEN_W-1:0] resolve_generation_seen[P];
  logic          [P-1:0]            port_reenable;
  logic          [P-1:0]            port_masked;
  logic          [P-1:0]            port_dead;
  logic          [P-1:0]            port_up;
  logic          [P-1:0]            port_restarting;
  logic          [P-1:0]            flush_request;
  logic                             vote_corrected;
  logic          [P-1:0]            link_vote_corrected;
  logic          [P-1:0]            outq_vote_corrected;
  logic                             switch_vote_corrected;
  logic          [P-1:0][SEQ_W-1:0] replay_unknown;
  logic          [P-1:0][SEQ_W-1:0] rx_expected;
  logic          [P-1:0]            rx_kept;
  logic          [P-1:0][WINDOW_GEN_W-1:0] window_generation;

  logic          [P-1:0]            link_up;
  logic          [P-1:0]            link_dead;
  logic          [P-1:0]            restart_seen;
  logic          [G-1:0]            clone_done;
  int unsigned                      table_errors          [G];

  hmk_cfg_if cfg_bus ();
  hmk_port_ctrl_if port_bus[P] ();
  hmk_timeout_if timeout_bus[P] ();
  hmk_table_access_if table_bus[G] ();
  hmk_flit_if response_bus ();
  hmk_credit_if response_credit_bus ();
  hmk_txq_if request_bus ();
  hmk_credit_if request_credit_bus ();

  int unsigned errors;
  int unsigned cycle;
  string       test_name;
  int unsigned seed;

  // ---------------------------------------------------------------------------
  // Design and models
  // ---------------------------------------------------------------------------

  for (genvar p = 0; p < P; p++) begin : g_bus
    assign port_bus[p].link_up      = link_up[p];
    assign port_bus[p].link_dead    = link_dead[p];
    assign port_bus[p].link_retrain = 1'b0;
    assign port_bus[p].restart_req  = 1'b0;
    assign port_bus[p].held         = '0;
    assign restart_seen[p]          = port_bus[p].restart;
    assign timeout_bus[p].busy      = '0;
    assign timeout_bus[p].forward   = '0;
    assign timeout_bus[p].hold      = '0;
  end

`ifdef HMK_MGMT_REAL_TABLE
  // The route table itself, with its lookup ports idle
  hmk_lookup_if lookup_bus[P] ();
  table_events_t [G-1:0] real_events;

  for (genvar p = 0; p < P; p++) begin : g_lookup
    assign lookup_bus[p].req   = 1'b0;
    assign lookup_bus[p].dest  = '0;
    assign lookup_bus[p].epoch = 1'b0;
    assign lookup_bus[p].vc    = '0;
  end

  logic [G-1:0] real_upset;

  for (genvar g = 0; g < G; g++) begin : g_table
    hmk_table #(
        .GROUP(g)
    ) u_table (
        .clk            (clk),
        .rst_n          (rst_n),
        .lookup         (lookup_bus[g*GROUP_SIZE+:GROUP_SIZE]),
        .access         (table_bus[g]),
        .cfg            (cfg_bus),
        .events         (real_events[g]),
        .upset_corrected(real_upset[g])
    );
    assign clone_done[g]   = 1'b0;
    assign table_errors[g] = 0;
  end

  assign dut_table_events = real_events;
`else
  for (genvar g = 0; g < G; g++) begin : g_table
    hmk_mgmt_table_model #(
        .COPY(g)
    ) u_model (
        .clk            (clk),
        .rst_n          (rst_n),
        .access         (table_bus[g]),
        .clone_done     (clone_done[g]),
        .protocol_errors(table_errors[g])
    );
  end


  assign dut_table_events = table_events;
`endif

  logic [P-1:0]             vc0_spend;
  logic [P-1:0]             vc0_return;
  logic [P-1:0]             vc0_load;
  logic [P-1:0][HELD_W-1:0] vc0_held;
  logic                     unit_upset;

  assign unit_upset = 1'b0;
  assign vc0_spend  = '0;
  assign vc0_return = '0;
  assign vc0_load   = '0;
  assign vc0_held   = '0;

  hmk_fault u_fault (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg_bus),
      .port           (port_bus),
      .timeout        (timeout_bus),
      .cfg_we         (cfg_we),
      .cfg_wmask      (cfg_wmask),
      .cfg_wdata      (cfg_wdata),
      .port_restart   (port_restart),
      .port_reenable  (port_reenable),
      .upset_corrected(unit_upset),
      .vc0_spend      (vc0_spend),
      .vc0_return     (vc0_return),
      .vc0_load       (vc0_load),
      .vc0_held       (vc0_held),
      .port_masked    (port_masked),
      .port_dead      (port_dead),
      .port_up        (port_up),
      .port_restarting(port_restarting),
      .vote_corrected (vote_corrected)
  );

  localparam int unsigned REPAIR_SOURCES = 2 + 2 * P;

  logic [REPAIR_SOURCES-1:0] repaired;

  assign repaired = {
    outq_vote_corrected, link_vote_corrected, switch_vote_corrected, vote_corrected
  };

  hmk_mgmt #(
      .REPAIR_SOURCES(REPAIR_SOURCES)
  ) u_mgmt (
      .clk            (clk),
      .rst_n          ({hmk_mgmt_pkg::MGMT_LEAVES{rst_n}}),
      .apb_rst_n      (apb_rst_n),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .irq            (irq),
      .link_events    (link_events),
      .inbuf_events   (inbuf_events),
      .route_events   (route_events),
      .outq_events    (outq_events),
      .table_events   (dut_table_events),
      .table_access   (table_bus),
      .cfg            (cfg_bus),
      .cfg_we         (cfg_we),
      .cfg_wmask      (cfg_wmask),
      .cfg_wdata      (cfg_wdata),
      .port_restart   (port_restart),
      .port_reenable  (port_reenable),
      .port_masked    (port_masked),
      .port_dead      (port_dead),
      .port_up        (port_up),
      .port_restarting(port_restarting),
      .flush_request  (flush_request),
      .repaired       (repaired),
      .replay_unknown (replay_unknown),
      .rx_expected    (rx_expected),
      .rx_kept        (rx_kept),
      .window_generation(window_generation),
      .port_resolve   (port_resolve),
      .resolve_known  (resolve_known),
      .resolve_expected(resolve_expected),
      .resolve_generation(resolve_generation),
      .response       (response_bus),
      .response_credit(response_credit_bus),
      .request        (request_bus),
      .request_credit (request_credit_bus)
  );

  // The unit's APB reset comes straight from the bench, or from a pin through
  // the synchronizer that hmk_router places in front of it
  logic apb_direct_n;
  logic apb_pin_n;
  logic apb_synced_n;

  hmk_rst_sync_voted u_apb_sync (
      .clk       (clk),
      .rst_in_n  (apb_pin_n),
      .copy_rst_n(),
      .rst_n     (apb_synced_n)
  );

  assign apb_rst_n = apb_direct_n && apb_synced_n;

  // ---------------------------------------------------------------------------
  // Clock, watchdog, helpers
  // ---------------------------------------------------------------------------

  // Resolve writes toward the links
  always @(posedge clk) begin
    for (int p = 0; p < P; p++) begin
      if (rst_n && port_resolve[p]) begin
        resolve_pulses[p]++;
        resolve_known_seen[p]    = resolve_known;
        resolve_expected_seen[p] = resolve_expected;
        resolve_generation_seen[p] = resolve_generation;
      end
    end
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED %s: watchdog expired", test_name);
      $fatal(1);
    end
  end

  task automatic fail(input string why);
    errors++;
    if (errors < 20) $display("ERROR at cycle %0d: %s", cycle, why);
  endtask

  task automatic step(input int unsigned n = 1);
    repeat (n) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Register model
  // ---------------------------------------------------------------------------

  access_e        kind_of [logic [15:0]];
  logic    [31:0] mask_of [logic [15:0]];
  logic    [31:0] reset_of[logic [15:0]];
  logic    [31:0] model   [logic [15:0]];
  logic    [15:0] mapped  [$];

  task automatic add_register(input logic [15:0] address, input access_e kind,
                              input logic [31:0] mask, input logic [31:0] reset_value);
    kind_of[address]  = kind;
    mask_of[address]  = mask;
    reset_of[address] = reset_value;
    mapped.push_back(address);
  endtask

  function automatic logic [15:0] port_address(input int unsigned p, input logic [15:0] offset);
    return A_PORT_BASE + 16'(p * PORT_STRIDE) + offset;
  endfunction

  task automatic build_map();
    logic [31:0] build;
    build = {16'(TABLE_ROWS), 4'(G), 4'd4, 8'(P)};
    add_register(A_ID, K_RO, '0, 32'h484D_4B52);
    add_register(A_VERSION, K_RO, '0, 32'h0001_0000);
    add_register(A_BUILD, K_RO, '0, build);
    add_register(A_IRQ_STATUS, K_W1C, 32'h7F, '0);
    add_register(A_IRQ_ENABLE, K_RW, 32'h7F, '0);
    add_register(A_VOTE_CORRECTED, K_RC, '1, '0);
    add_register(A_INBAND_STATUS, K_RO, '0, 32'h1);
    add_register(A_INBAND_REQUESTS, K_RC, '1, '0);
    add_register(A_INBAND_DISCARDS, K_RC, '1, '0);
    add_register(A_PORT_ENABLE, K_RW, PORT_MASK, PORT_MASK);
    add_register(A_EDGE_PORT, K_RW, PORT_MASK, '0);
    add_register(A_PACKET_TIMEOUT, K_RW, 32'hFFFF, 32'd2048);
    add_register(A_HEARTBEAT_PERIOD, K_RW, 32'hFF, 32'd64);
    add_register(A_ESCAPE_WAIT, K_RW, 32'hFFFF, 32'd64);
    add_register(A_COST_SHIFT, K_RW, 32'h7, 32'd1);
    add_register(A_NONMINIMAL_BIAS, K_RW, 32'hFF, 32'd8);
    add_register(A_SCRUB_INTERVAL, K_RW, 32'hFFFF, 32'd1024);
    add_register(A_MAINT_WAIT, K_RW, 32'hFF, 32'd16);
    add_register(A_ACTIVE_EPOCH, K_RW, 32'h1, '0);
    add_register(A_VC0_HOLD, K_RW, 32'h1, '0);
    for (int p = 0; p < P; p++) add_register(A_LINK_GROUP + 16'(4 * p), K_RW, PORT_FIELD, 32'(p));
    add_register(A_TABLE_ROW, K_RW, 32'h0301_0FFF, '0);
    add_register(A_TABLE_ENTRY, K_RW, 32'h8000_0000 | (PORT_FIELD << 8) | PORT_FIELD, '0);
    add_register(A_TABLE_MINIMAL, K_RW, PORT_MASK, '0);
    add_register(A_TABLE_NONMINIMAL, K_RW, PORT_MASK, '0);
    add_register(A_TABLE_CMD, K_WO, '0, '0);
    add_register(A_TABLE_STATUS, K_RO, '0, '0);
    for (int g = 0; g < G; g++) begin
      for (int k = 0; k < 4; k++)
      add_register(A_TABLE_COUNTERS + 16'(16 * g + 4 * k), K_RC, '1, '0);
    end
    for (int k = 0; k < 8; k++) add_register(A_EPOCH_COUNTERS + 16'(4 * k), K_WRAP, '0, '0);
    for (int p = 0; p < P; p++) begin
      add_register(port_address(p, O_PORT_CTRL), K_WO, '0, '0);
      // Port 0 is live and up; link ports start with their link down
      add_register(port_address(p, O_PORT_STATUS), K_RO, '0, (p == 0) ? 32'h3 : 32'h0);
      for (logic [15:0] o = O_FIRST_COUNTER; o <= O_LAST_COUNTER; o += 4) begin
        add_register(port_address(p, o), K_RC, '1, '0);
      end
      add_register(port_address(p, O_REPLAY_UNKNOWN), K_WO, '0, '0);
      add_register(port_address(p, O_REPLAY_UNRESOLVED), K_RC, '1, '0);
    end
    foreach (reset_of[a]) model[a] = reset_of[a];
  endtask

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------

  int unsigned last_waits;
  int unsigned accept_cycle;

  // Starts right after a falling edge and returns right after one
  task automatic apb(input bit write, input logic [15:0] address, input logic [31:0] wdata,
                     output logic [31:0] rdata, output bit error);
    int unsigned waits;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = address;
    pwdata  = wdata;
    step();
    penable      = 1'b1;
    accept_cycle = cycle;
    waits        = 0;
    while (!pready) begin
      step();
      waits++;
      if (waits > 2000) begin
        fail("APB access never completed");
        break;
      end
    end
    rdata      = prdata;
    error      = pslverr;
    last_waits = waits;
    step();
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(input logic [15:0] address, input logic [31:0] wdata,
                           input bit expect_error = 0);
    logic [31:0] rdata;
    bit          error;
    apb(1'b1, address, wdata, rdata, error);
    if (error !== expect_error)
      fail($sformatf("write %h: pslverr %0d expected %0d", address, error, expect_error));
  endtask

  task automatic apb_read(input logic [15:0] address, output logic [31:0] rdata,
                          input bit expect_error = 0);
    bit error;
    apb(1'b0, address, '0, rdata, error);
    if (error !== expect_error)
      fail($sformatf("read %h: pslverr %0d expected %0d", address, error, expect_error));
  endtask

  task automatic check_read(input logic [15:0] address, input logic [31:0] expected,
                            input string what = "");
    logic [31:0] rdata;
    apb_read(address, rdata);
    if (rdata !== expected)
      fail($sformatf("%s read %h = %h, expected %h", what, address, rdata, expected));
  endtask

  // ---------------------------------------------------------------------------
  // Event sources and counter model
  // ---------------------------------------------------------------------------

  logic [31:0] port_model [P][32];
  logic [31:0] table_model[G][ 4];
  logic [31:0] epoch_model[2][ 4];
  bit          events_on;
  real         density;

  function automatic bit port_event(input int unsigned p, input int unsigned word);
    unique case (word * 4)
      'h08: return link_events[p].crc_error;
      'h0C: return link_events[p].replay;
      'h10: return link_events[p].link_death;
      'h14: return link_events[p].retrain;
      'h18: return link_events[p].replay_truncated;
      'h1C: return link_events[p].ecc_corrected;
      'h20: return link_events[p].ecc_uncorrectable;
      'h24: return link_events[p].protocol_error;
      'h28: return inbuf_events[p].ecc_corrected;
      'h2C: return inbuf_events[p].head_discard;
      'h30: return inbuf_events[p].body_error;
      'h34: return inbuf_events[p].flush;
      'h38: return inbuf_events[p].credit_violation;
      'h3C: return inbuf_events[p].protocol_error;
      'h40: return inbuf_events[p].link_close;
      'h44: return inbuf_events[p].truncation;
      'h48: return inbuf_events[p].flit_in;
      'h4C: return inbuf_events[p].packet_in;
      'h50: return route_events[p].drop_range;
      'h54: return route_events[p].drop_invalid;
      'h58: return route_events[p].drop_uncorrectable;
      'h5C: return route_events[p].drop_no_port;
      'h60: return outq_events[p].ecc_corrected;
      'h64: return outq_events[p].xbar_error;
      'h68: return outq_events[p].error_end_out;
      'h6C: return outq_events[p].flit_out;
      'h70: return outq_events[p].packet_out;
      'h74: return outq_events[p].leave;
      'h7C: return link_events[p].replay_unresolved;
      default: return 1'b0;
    endcase
  endfunction

  // Counter codeword: 32-bit count and a 2-bit pending step, Hsiao columns
  // of odd weight three or more taken by weight, then by value
  localparam int COUNTER_DATA_W = 34;
  localparam int COUNTER_CHECK_W = 7;

  function automatic logic [COUNTER_CHECK_W-1:0] counter_check(
      input logic [COUNTER_DATA_W-1:0] data);
    logic [COUNTER_CHECK_W-1:0] check;
    int column;
    check  = '0;
    column = 0;
    for (int weight = 3; weight <= COUNTER_CHECK_W; weight += 2) begin
      for (int value = 0; value < (1 << COUNTER_CHECK_W); value++) begin
        if ($countones(value) == weight && column < COUNTER_DATA_W) begin
          if (data[column]) check ^= COUNTER_CHECK_W'(value);
          column++;
        end
      end
    end
    return check;
  endfunction

  function automatic logic [31:0] saturate(input logic [31:0] value, input int unsigned add);
    logic [32:0] sum;
    sum = {1'b0, value} + 33'(add);
    return sum[32] ? 32'hFFFF_FFFF : sum[31:0];
  endfunction

  localparam int unsigned EVENT_BITS = $bits(
      link_events_t
  ) + $bits(
      inbuf_events_t
  ) + $bits(
      route_events_t
  ) + $bits(
      outq_events_t
  );

  function automatic logic [EVENT_BITS-1:0] random_bits(input real chance);
    logic [EVENT_BITS-1:0] value;
    for (int i = 0; i < EVENT_BITS; i++) value[i] = ($urandom_range(999) < int'(chance * 1000.0));
    return value;
  endfunction

  // Events are driven after the falling edge and counted into the model at once
  task automatic account_events();
    for (int p = 0; p < P; p++) begin
      for (int w = 2; w <= 31; w++) begin
        if (port_event(p, w)) port_model[p][w] = saturate(port_model[p][w], 1);
      end
      if (route_events[p].stamp) begin
        epoch_model[route_events[p].stamp_epoch][1]++;
        if (route_events[p].stamp_vc0) epoch_model[route_events[p].stamp_epoch][0]++;
      end
      if (route_events[p].leave) begin
        epoch_model[route_events[p].leave_epoch][3]++;
        if (route_events[p].leave_vc0) epoch_model[route_events[p].leave_epoch][2]++;
      end
      if (outq_events[p].leave) begin
        epoch_model[outq_events[p].leave_epoch][3]++;
        if (outq_events[p].leave_vc0) epoch_model[outq_events[p].leave_epoch][2]++;
      end
    end
    for (int g = 0; g < G; g++) begin
      if (table_events[g].lookup_corrected) table_model[g][0] = saturate(table_model[g][0], 1);
      if (table_events[g].scrub_corrected) table_model[g][1] = saturate(table_model[g][1], 1);
      if (table_events[g].scrub_uncorrectable) table_model[g][2] = saturate(table_model[g][2], 1);
      if (table_events[g].clone_done) table_model[g][3] = saturate(table_model[g][3], 1);
    end
  endtask

  bit manual_events;

  always @(negedge clk) begin
    if (events_on) begin
      for (int p = 0; p < P; p++) begin
        {link_events[p], inbuf_events[p], route_events[p], outq_events[p]} = random_bits(density);
      end
      link_events[0] = '0;
      for (int g = 0; g < G; g++) begin
        table_events[g] = table_events_t'($urandom_range(15) & $urandom_range(15));
        table_events[g].clone_done = table_events[g].clone_done | clone_done[g];
      end
      account_events();
    end else if (!manual_events) begin
      clear_events();
      account_events();
    end
    if (!rst_n) clear_models();
  end

  task automatic clear_events();
    link_events  = '0;
    inbuf_events = '0;
    route_events = '0;
    outq_events  = '0;
    for (int g = 0; g < G; g++) table_events[g] = table_events_t'({3'b000, clone_done[g]});
  endtask

  // One cycle of hand-picked events, counted into the model
  task automatic pulse_events();
    account_events();
    step();
    clear_events();
    account_events();
  endtask

  task automatic clear_models();
    for (int p = 0; p < P; p++) for (int w = 0; w < 32; w++) port_model[p][w] = '0;
    for (int g = 0; g < G; g++) for (int k = 0; k < 4; k++) table_model[g][k] = '0;
    for (int e = 0; e < 2; e++) for (int k = 0; k < 4; k++) epoch_model[e][k] = '0;
  endtask

  task automatic check_all_counters(input string what);
    for (int p = 0; p < P; p++) begin
      for (int w = 2; w <= 31; w++) begin
        if (w != 30) check_read(port_address(p, 16'(4 * w)), port_model[p][w], what);
      end
    end
    for (int g = 0; g < G; g++) begin
      for (int k = 0; k < 4; k++)
      check_read(A_TABLE_COUNTERS + 16'(16 * g + 4 * k), table_model[g][k], what);
    end
    for (int e = 0; e < 2; e++) begin
      for (int k = 0; k < 4; k++)
      check_read(A_EPOCH_COUNTERS + 16'(16 * e + 4 * k), epoch_model[e][k], what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Port 0 request source and response sink
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [VC_W-1:0] vc;
    flit_t           flit;
  } port_flit_t;

  typedef struct {
    logic [63:0] head;
    logic [63:0] tail;
  } response_t;

  port_flit_t  request_queue  [      $];
  response_t   expected_queue [NUM_VCS] [$];
  bit          response_open  [NUM_VCS];
  int unsigned taken          [NUM_VCS];
  int unsigned credited       [NUM_VCS];
  int unsigned held           [NUM_VCS];
  int unsigned responses;
  int unsigned response_cycles[      $];
  int unsigned tail_cycle;
  bit          take_pending;
  real         drain_chance;

  always @(negedge clk) begin
    if (!rst_n) begin
      request_bus.valid = 1'b0;
      take_pending      = 1'b0;
    end else begin
      if (take_pending) begin
        if (request_queue[0].flit.kind == KIND_TAIL) tail_cycle = cycle - 1;
        taken[request_queue[0].vc]++;
        void'(request_queue.pop_front());
      end
      request_bus.valid = (request_queue.size() != 0);
      if (request_bus.valid) begin
        request_bus.vc   = request_queue[0].vc;
        request_bus.flit = request_queue[0].flit;
      end
      take_pending = request_bus.valid && request_bus.ready;
    end
  end

  task automatic check_response(input logic [VC_W-1:0] vc, input flit_t flit);
    int unsigned shared;
    shared = 0;
    for (int v = 0; v < NUM_VCS; v++)
      if (held[v] > MGMT_VC_RESERVED) shared += held[v] - MGMT_VC_RESERVED;
    if (!(held[vc] < MGMT_VC_RESERVED || shared < MGMT_SHARED_POOL))
      fail("response flit beyond port 0 credits");
    held[vc]++;
    if (expected_queue[vc].size() == 0) begin
      fail($sformatf("unexpected response flit on vc %0d", vc));
      return;
    end
    if (!response_open[vc]) begin
      response_open[vc] = 1'b1;
      if (flit.kind != KIND_HEAD)
        fail($sformatf("response on vc %0d starts with kind %0d", vc, flit.kind));
      if (flit.data !== expected_queue[vc][0].head) begin
        fail($sformatf(
             "response head on vc %0d: %h, expected %h", vc, flit.data, expected_queue[vc][0].head
             ));
      end
    end else begin
      response_open[vc] = 1'b0;
      if (flit.kind != KIND_TAIL)
        fail($sformatf("response on vc %0d ends with kind %0d", vc, flit.kind));
      if (flit.data !== expected_queue[vc][0].tail) begin
        fail($sformatf(
             "response tail on vc %0d: %h, expected %h", vc, flit.data, expected_queue[vc][0].tail
             ));
      end
      void'(expected_queue[vc].pop_front());
      responses++;
      response_cycles.push_back(cycle);
    end
  endtask

  // Credits for consumed requests, responses and the port 0 buffer drain
  always @(negedge clk) begin
    response_credit_bus.valid = 1'b0;
    response_credit_bus.vc    = '0;
    if (!rst_n) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        held[v]          = 0;
        response_open[v] = 1'b0;
      end
    end else begin
      if (request_credit_bus.valid) credited[request_credit_bus.vc]++;
      if (response_bus.valid) check_response(response_bus.vc, response_bus.flit);
      if ($urandom_range(999) < int'(drain_chance * 1000.0)) begin
        int v;
        v = $urandom_range(NUM_VCS - 1);
        if (held[v] != 0) begin
          held[v]--;
          response_credit_bus.valid = 1'b1;
          response_credit_bus.vc    = VC_W'(v);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference access for in-band requests
  // ---------------------------------------------------------------------------

  function automatic void model_access(input bit write, input logic [15:0] address,
                                       input logic [31:0] wdata, output logic [31:0] rdata,
                                       output bit error);
    rdata = '0;
    error = 1'b0;
    if (address[1:0] != 2'b00 || !kind_of.exists(address)) begin
      error = 1'b1;
      return;
    end
    if (write) begin
      unique case (kind_of[address])
        K_RO, K_WRAP: error = 1'b1;
        K_RW:         model[address] = wdata & mask_of[address];
        K_W1C:        model[address] = model[address] & ~wdata;
        K_RC:         model[address] = '0;
        default:      ;
      endcase
    end else begin
      rdata = (kind_of[address] == K_WO) ? '0 : model[address];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Test: registers, access types, errors and wait states
  // ---------------------------------------------------------------------------

  task automatic check_waits(input string what);
    if (last_waits != WAIT_STATES)
      fail($sformatf("%s: %0d wait states, expected %0d", what, last_waits, WAIT_STATES));
  endtask

  task automatic test_regs();
    logic [15:0] unmapped[$];
    logic [31:0] value;
    logic [31:0] rdata;

    // Reset values
    foreach (mapped[i]) begin
      check_read(mapped[i], reset_of[mapped[i]], "reset");
      check_waits("read");
    end

    // Read and write registers
    foreach (mapped[i]) begin
      logic [15:0] a;
      a = mapped[i];
      if (kind_of[a] == K_RW) begin
        value = $urandom();
        apb_write(a, value);
        check_waits("write");
        model[a] = value & mask_of[a];
        check_read(a, model[a], "read back");
      end
    end

    // Port status includes the enable bit, so every port is enabled again
    apb_write(A_PORT_ENABLE, PORT_MASK);
    model[A_PORT_ENABLE] = PORT_MASK;

    // Write-only, write-one-to-clear and counters
    foreach (mapped[i]) begin
      logic [15:0] a;
      a = mapped[i];
      unique case (kind_of[a])
        K_WO: begin
          apb_write(a, 32'h0);
          check_read(a, '0, "write-only");
        end
        K_W1C, K_RC: begin
          apb_write(a, $urandom());
          check_read(a, '0, "clear");
        end
        K_RO, K_WRAP: begin
          apb_write(a, $urandom(), 1'b1);
          check_waits("error write");
          check_read(a, model[a], "read-only after write");
        end
        default: ;
      endcase
    end

    // Misaligned addresses
    foreach (mapped[i]) begin
      if (i % 7 == 0 || mapped[i] < 16'h1000) begin
        for (int o = 1; o < 4; o++) begin
          apb_read(mapped[i] + 16'(o), rdata, 1'b1);
          apb_write(mapped[i] + 16'(o), $urandom(), 1'b1);
        end
      end
    end

    // Unmapped addresses
    unmapped = '{
        16'h000C,
        16'h001C,
        16'h002C,
        16'h0030,
        16'h00FC,
        16'h012C,
        16'h017C,
        16'h0218,
        16'h021C,
        16'h027C,
        16'h02C0,
        16'h0320,
        16'h0400,
        16'h0FFC,
        16'h2000,
        16'h8000,
        16'hFFFC
    };
    if (P < 32) begin
      unmapped.push_back(A_LINK_GROUP + 16'(4 * P));
      unmapped.push_back(port_address(P, 16'h0));
      unmapped.push_back(port_address(P, 16'h8));
    end
    if (G < 4) unmapped.push_back(A_TABLE_COUNTERS + 16'(16 * G));
    foreach (unmapped[i]) begin
      apb_read(unmapped[i], rdata, 1'b1);
      if (rdata !== '0) fail($sformatf("unmapped read %h returned %h", unmapped[i], rdata));
      apb_write(unmapped[i], $urandom(), 1'b1);
      check_waits("unmapped write");
    end

    // Failed writes had no effect
    foreach (mapped[i]) begin
      if (kind_of[mapped[i]] == K_RW) check_read(mapped[i], model[mapped[i]], "after errors");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test: counters, saturation, clear on write, wrapping epoch counters
  // ---------------------------------------------------------------------------

  task automatic test_counters();
    logic        [31:0] rdata;
    int unsigned        counted;
    int                 event_cycles[$];

    // Random traffic, several events per cycle
    density   = 0.08;
    events_on = 1'b1;
    step(600);
    events_on = 1'b0;
    step(4);
    check_all_counters("traffic");

    // Voted register repairs
    for (int i = 0; i < 3; i++) begin
      cfg_t value;
      value = cfg_bus.cfg;
      value.scrub_interval[i] = ~value.scrub_interval[i];
      // A half-cycle force looks like an upset, caught by exactly one edge
      force u_fault.u_config.copy_q[1] = value;
      #3;
      release u_fault.u_config.copy_q[1];
      step(4);
    end
    // An upset in an epoch counter copy
    begin
      logic [31:0] value;
      value = u_mgmt.u_counters.g_epoch[0].g_counter[1].u_counter.q ^ 32'h0001_0000;
      force u_mgmt.u_counters.g_epoch[0].g_counter[1].u_counter.copy_q[2] = value;
      #3;
      release u_mgmt.u_counters.g_epoch[0].g_counter[1].u_counter.copy_q[2];
      step(4);
    end
    check_read(A_VOTE_CORRECTED, 32'd4, "vote corrected");
    apb_write(A_VOTE_CORRECTED, '1);
    check_read(A_VOTE_CORRECTED, 32'd0, "vote corrected cleared");

    // Clear half of the counters
    for (int p = 0; p < P; p++) begin
      for (int w = 2; w <= 31; w++) begin
        if (w != 30 && $urandom_range(1)) begin
          apb_write(port_address(p, 16'(4 * w)), $urandom());
          port_model[p][w] = '0;
        end
      end
    end
    for (int g = 0; g < G; g++) begin
      apb_write(A_TABLE_COUNTERS + 16'(16 * g + 4), '0);
      table_model[g][1] = '0;
    end
    check_all_counters("partial clear");

    // Epoch counters refuse writes
    apb_write(A_EPOCH_COUNTERS + 16'h4, 32'h0, 1'b1);
    check_all_counters("epoch write");

    // Saturation of IN_FLITS on port 1
    manual_events = 1'b1;
    force u_mgmt.u_counters.g_port[1].g_word[18].g_counter.u_counter.data_q = COUNTER_DATA_W'(
        32'hFFFF_FFFD);
    force u_mgmt.u_counters.g_port[1].g_word[18].g_counter.u_counter.check_q = counter_check(
        COUNTER_DATA_W'(32'hFFFF_FFFD)
    );
    step();
    release u_mgmt.u_counters.g_port[1].g_word[18].g_counter.u_counter.data_q;
    release u_mgmt.u_counters.g_port[1].g_word[18].g_counter.u_counter.check_q;
    port_model[1][18] = 32'hFFFF_FFFD;
    for (int i = 0; i < 6; i++) begin
      inbuf_events[1].flit_in = 1'b1;
      pulse_events();
    end
    step(3);
    check_read(port_address(1, 16'h48), 32'hFFFF_FFFF, "saturated");
    apb_write(port_address(1, 16'h48), 32'h0);
    port_model[1][18] = '0;
    check_read(port_address(1, 16'h48), 32'h0, "cleared after saturation");

    // Wrap of STAMPED_ALL of epoch 1 with several stamps in one cycle
    force u_mgmt.u_counters.g_epoch[1].g_counter[1].u_counter.copy_q[0] = 32'hFFFF_FFFE;
    force u_mgmt.u_counters.g_epoch[1].g_counter[1].u_counter.copy_q[1] = 32'hFFFF_FFFE;
    force u_mgmt.u_counters.g_epoch[1].g_counter[1].u_counter.copy_q[2] = 32'hFFFF_FFFE;
    step();
    release u_mgmt.u_counters.g_epoch[1].g_counter[1].u_counter.copy_q[0];
    release u_mgmt.u_counters.g_epoch[1].g_counter[1].u_counter.copy_q[1];
    release u_mgmt.u_counters.g_epoch[1].g_counter[1].u_counter.copy_q[2];
    epoch_model[1][1] = 32'hFFFF_FFFE;
    for (int p = 0; p < 3; p++) begin
      route_events[p].stamp       = 1'b1;
      route_events[p].stamp_epoch = 1'b1;
    end
    pulse_events();
    step(4);
    check_read(A_EPOCH_COUNTERS + 16'h14, 32'h0000_0001, "stamped wrap");

    // Every port leaves in one cycle on both sources
    force u_mgmt.u_counters.g_epoch[0].g_counter[3].u_counter.copy_q[0] = 32'hFFFF_FFFF;
    force u_mgmt.u_counters.g_epoch[0].g_counter[3].u_counter.copy_q[1] = 32'hFFFF_FFFF;
    force u_mgmt.u_counters.g_epoch[0].g_counter[3].u_counter.copy_q[2] = 32'hFFFF_FFFF;
    step();
    release u_mgmt.u_counters.g_epoch[0].g_counter[3].u_counter.copy_q[0];
    release u_mgmt.u_counters.g_epoch[0].g_counter[3].u_counter.copy_q[1];
    release u_mgmt.u_counters.g_epoch[0].g_counter[3].u_counter.copy_q[2];
    epoch_model[0][3] = 32'hFFFF_FFFF;
    for (int p = 0; p < P; p++) begin
      route_events[p].leave = 1'b1;
      outq_events[p].leave = 1'b1;
      route_events[p].leave_vc0 = p[0];
    end
    pulse_events();
    step(4);
    check_read(A_EPOCH_COUNTERS + 16'h0C, 32'(2 * P - 1), "left wrap");
    check_all_counters("after wrap");

    // Clear under traffic: events from the cycle after acceptance survive
    fork
      begin
        for (int c = 0; c < 40; c++) begin
          inbuf_events[2].packet_in = 1'b1;
          event_cycles.push_back(cycle);
          step();
        end
        inbuf_events[2].packet_in = 1'b0;
      end
      begin
        step(10);
        apb_write(port_address(2, 16'h4C), 32'h0);
      end
    join
    counted = 0;
    foreach (event_cycles[i]) if (event_cycles[i] > accept_cycle) counted++;
    step(3);
    check_read(port_address(2, 16'h4C), 32'(counted), "clear under traffic");

    // Read under traffic covers events up to acceptance
    apb_write(port_address(2, 16'h4C), 32'h0);
    event_cycles.delete();
    fork
      begin
        for (int c = 0; c < 40; c++) begin
          inbuf_events[2].packet_in = 1'b1;
          event_cycles.push_back(cycle);
          step();
        end
        inbuf_events[2].packet_in = 1'b0;
      end
      begin
        step(12);
        apb_read(port_address(2, 16'h4C), rdata);
      end
    join
    counted = 0;
    foreach (event_cycles[i]) if (event_cycles[i] <= accept_cycle) counted++;
    if (rdata !== 32'(counted))
      fail($sformatf("read under traffic %0d, expected %0d", rdata, counted));
    manual_events = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Test: interrupts
  // ---------------------------------------------------------------------------

  task automatic expect_irq(input int unsigned cause, input logic [6:0] status, input string what);
    logic [31:0] rdata;
    step(3);
    apb_read(A_IRQ_STATUS, rdata);
    if (rdata !== 32'(status))
      fail($sformatf("%s: IRQ_STATUS %h, expected %h", what, rdata, status));
    if (irq !== 1'b0) fail($sformatf("%s: irq high while disabled", what));
    apb_write(A_IRQ_ENABLE, 32'h7F & ~(32'd1 << cause));
    step(2);
    if (irq !== 1'b0) fail($sformatf("%s: irq high with its cause disabled", what));
    apb_write(A_IRQ_ENABLE, 32'd1 << cause);
    step(2);
    if (irq !== 1'b1) fail($sformatf("%s: irq low with its cause enabled", what));
    apb_write(A_IRQ_STATUS, 32'd1 << cause);
    step(2);
    if (irq !== 1'b0) fail($sformatf("%s: irq high after clear", what));
    apb_write(A_IRQ_ENABLE, 32'h0);
    apb_write(A_IRQ_STATUS, 32'h7F);
    check_read(A_IRQ_STATUS, 32'h0, what);
  endtask

  task automatic test_irq();
    logic [31:0] rdata;
    manual_events = 1'b1;
    link_up       = '1;
    step(4);

    link_events[3].link_death = 1'b1;
    pulse_events();
    expect_irq(IRQ_LINK_DEATH, 7'h01, "link death");

    link_dead[3] = 1'b1;
    step();
    link_dead[3] = 1'b0;
    expect_irq(IRQ_PORT_MASKED, 7'h02, "port masked");

    // Packets discarded by a commanded restart count in IN_FLUSH only
    inbuf_events[2].flush = 1'b1;
    pulse_events();
    step(3);
    check_read(A_IRQ_STATUS, 32'h0, "restart discard");

    // A pointer or free-list flush sets FLUSH once, whatever it discards
    flush_request[2] = 1'b1;
    step(3);
    expect_irq(IRQ_FLUSH, 7'h04, "flush");
    step(3);
    check_read(A_IRQ_STATUS, 32'h0, "flush request still high");
    flush_request[2] = 1'b0;
    step();
    flush_request[P-1] = 1'b1;
    step();
    flush_request[P-1] = 1'b0;
    expect_irq(IRQ_FLUSH, 7'h04, "one-cycle flush");

    for (int source = 0; source < 6; source++) begin
      unique case (source)
        0: link_events[1].ecc_uncorrectable = 1'b1;
        1: inbuf_events[P-1].head_discard = 1'b1;
        2: inbuf_events[0].body_error = 1'b1;
        3: outq_events[2].xbar_error = 1'b1;
        4: route_events[1].drop_uncorrectable = 1'b1;
        default: table_events[G-1].scrub_uncorrectable = 1'b1;
      endcase
      pulse_events();
      expect_irq(IRQ_UNCORRECTABLE, 7'h08, $sformatf("uncorrectable source %0d", source));
    end

    for (int source = 0; source < 3; source++) begin
      unique case (source)
        0: inbuf_events[1].truncation = 1'b1;
        1: inbuf_events[2].link_close = 1'b1;
        default: link_events[3].replay_truncated = 1'b1;
      endcase
      pulse_events();
      expect_irq(IRQ_TRUNCATION, 7'h10, $sformatf("truncation source %0d", source));
    end

    apb_write(A_TABLE_CMD, 32'd1);
    step(20);
    expect_irq(IRQ_TABLE_DONE, 7'h20, "table done");

    apb_write(A_TABLE_CMD, 32'd3);
    step(5);
    apb_write(A_IRQ_STATUS, 32'h20);
    do apb_read(A_TABLE_STATUS, rdata); while (rdata[8]);
    expect_irq(IRQ_CLONE_DONE, 7'h40, "clone done");
    manual_events = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Test: indirect table access
  // ---------------------------------------------------------------------------

  function automatic logic [31:0] entry_word(input route_entry_t entry);
    return {entry.valid, 18'b0, 5'(entry.escape_port), 3'b0, 5'(entry.vc0_port)};
  endfunction

  task automatic wait_table(output logic [31:0] status);
    int unsigned polls;
    polls = 0;
    do begin
      apb_read(A_TABLE_STATUS, status);
      polls++;
    end while (status[0] && polls < 200);
    if (status[0]) fail("table command never finished");
  endtask

`ifndef HMK_MGMT_REAL_TABLE
  task automatic test_table();
    logic [31:0] status;
    route_entry_t entry;
    route_entry_t other;
    int unsigned row;
    int unsigned epoch;
    int unsigned copy;

    for (int trial = 0; trial < 24; trial++) begin
      row   = (trial < 4) ? trial + 2 : $urandom_range(TABLE_ROWS - 1);
      epoch = $urandom_range(1);
      copy  = $urandom_range(G - 1);
      entry = route_entry_t'({$urandom(), $urandom(), $urandom()});
      other = g_table[0].u_model.memory[row][!epoch];

      // Write one half in every copy
      apb_write(A_TABLE_ROW, 32'(row) | (32'(epoch) << 16) | (32'(copy) << 24));
      apb_write(A_TABLE_ENTRY, entry_word(entry));
      apb_write(A_TABLE_MINIMAL, 32'(entry.minimal));
      apb_write(A_TABLE_NONMINIMAL, 32'(entry.nonminimal));
      apb_write(A_TABLE_CMD, 32'd2);
      wait_table(status);
      if (status[4:0] !== 5'b00010) fail($sformatf("write status %h", status));
      for (int g = 0; g < G; g++) begin
        route_entry_t stored;
        unique case (g)
          0: stored = g_table[0].u_model.memory[row][epoch];
`ifdef HMK_LARGE
          1: stored = g_table[1].u_model.memory[row][epoch];
          2: stored = g_table[2].u_model.memory[row][epoch];
          default: stored = g_table[3].u_model.memory[row][epoch];
`else
          default: stored = g_table[0].u_model.memory[row][epoch];
`endif
        endcase
        if (stored !== entry)
          fail($sformatf("copy %0d row %0d epoch %0d: %h, expected %h", g, row, epoch, stored, entry
               ));
      end
      if (g_table[0].u_model.memory[row][!epoch] !== other) fail("other half changed");

      // Clear the entry registers and read the half back
      apb_write(A_TABLE_ENTRY, 32'h0);
      apb_write(A_TABLE_MINIMAL, 32'h0);
      apb_write(A_TABLE_NONMINIMAL, 32'h0);
      apb_write(A_TABLE_CMD, 32'd1);
      wait_table(status);
      if (status[1] !== 1'b1 || status[4] !== 1'b0) fail($sformatf("read status %h", status));
      if (status[2] !== (row == 3)) fail($sformatf("row %0d corrected flag %0d", row, status[2]));
      if (status[3] !== (row == 5))
        fail($sformatf("row %0d uncorrectable flag %0d", row, status[3]));
      check_read(A_TABLE_ENTRY, entry_word(entry), "entry");
      check_read(A_TABLE_MINIMAL, 32'(entry.minimal), "minimal");
      check_read(A_TABLE_NONMINIMAL, 32'(entry.nonminimal), "nonminimal");
    end

    // Rejected commands
    if (TABLE_ROWS < 4096) begin
      apb_write(A_TABLE_ROW, 32'(TABLE_ROWS));
      apb_write(A_TABLE_CMD, 32'd1);
      check_read(A_TABLE_STATUS, 32'h10, "row out of range");
    end
    if (G < 4) begin
      apb_write(A_TABLE_ROW, 32'(G) << 24);
      apb_write(A_TABLE_CMD, 32'd1);
      check_read(A_TABLE_STATUS, 32'h10, "copy out of range");
    end
    // The copy field matters to reads only
    if (G < 4) begin
      apb_write(A_TABLE_ROW, (32'(G) << 24) | 32'd7);
      apb_write(A_TABLE_CMD, 32'd2);
      wait_table(status);
      if (status[4:0] !== 5'b00010)
        fail($sformatf("write with a read-only copy field: status %h", status));
    end
    apb_write(A_TABLE_ROW, 32'h0);
    force table_bus[0].busy = 1'b1;
    apb_write(A_TABLE_CMD, 32'd1);
    check_read(A_TABLE_STATUS, 32'h01, "waiting for a busy copy");
    apb_write(A_TABLE_CMD, 32'd2);
    check_read(A_TABLE_STATUS, 32'h11, "command while busy");
    release table_bus[0].busy;
    wait_table(status);
    apb_write(A_TABLE_CMD, 32'd0);
    check_read(A_TABLE_STATUS, status, "no operation");

    // Clone, whose row field is ignored even when out of range
    apb_write(A_TABLE_ROW, 32'h1_0FFF);
    apb_write(A_TABLE_CMD, 32'd3);
    step(4);
    check_read(A_TABLE_STATUS, 32'h102, "clone active");
    apb_write(A_TABLE_CMD, 32'd3);
    check_read(A_TABLE_STATUS, 32'h110, "clone while active");
    do apb_read(A_TABLE_STATUS, status); while (status[8]);
    for (int r = 0; r < TABLE_ROWS; r++) begin
      if (g_table[0].u_model.memory[r][1] !== g_table[0].u_model.memory[r][0]) begin
        fail($sformatf("row %0d not cloned", r));
        break;
      end
    end
    step(4);
    for (int g = 0; g < G; g++)
      check_read(A_TABLE_COUNTERS + 16'(16 * g + 12), 32'd1, "clone done count");
    for (int g = 0; g < G; g++)
      if (table_errors[g] != 0)
        fail($sformatf("copy %0d saw %0d protocol errors", g, table_errors[g]));
  endtask

`else
  // Writes both halves of some rows in every copy, reads them back from every
  // copy, then clones the active half and reads the copies
  task automatic test_table_real();
    logic         [31:0] status;
    route_entry_t        written[2] [$];
    int unsigned         rows   [$];

    for (int i = 0; i < 12; i++) rows.push_back((i < 2) ? i : $urandom_range(TABLE_ROWS - 1));
    rows = rows.unique();

    foreach (rows[i]) begin
      for (int e = 0; e < 2; e++) begin
        route_entry_t entry;
        entry = route_entry_t'({$urandom(), $urandom(), $urandom()});
        written[e].push_back(entry);
        apb_write(A_TABLE_ROW, 32'(rows[i]) | (32'(e) << 16));
        apb_write(A_TABLE_ENTRY, entry_word(entry));
        apb_write(A_TABLE_MINIMAL, 32'(entry.minimal));
        apb_write(A_TABLE_NONMINIMAL, 32'(entry.nonminimal));
        apb_write(A_TABLE_CMD, 32'd2);
        wait_table(status);
        if (status[4:0] !== 5'b00010) fail($sformatf("write row %0d: status %h", rows[i], status));
      end
    end

    for (int copy = 0; copy < G; copy++) begin
      foreach (rows[i]) begin
        for (int e = 0; e < 2; e++) begin
          apb_write(A_TABLE_ROW, 32'(rows[i]) | (32'(e) << 16) | (32'(copy) << 24));
          apb_write(A_TABLE_CMD, 32'd1);
          wait_table(status);
          if (status[4:0] !== 5'b00010) fail($sformatf("read row %0d: status %h", rows[i], status));
          check_read(A_TABLE_ENTRY, entry_word(written[e][i]), $sformatf(
                     "copy %0d half %0d", copy, e));
          check_read(A_TABLE_MINIMAL, 32'(written[e][i].minimal), "minimal");
          check_read(A_TABLE_NONMINIMAL, 32'(written[e][i].nonminimal), "nonminimal");
        end
      end
    end

    // Clone of the active half 0 into half 1
    apb_write(A_TABLE_CMD, 32'd3);
    do apb_read(A_TABLE_STATUS, status); while (status[8]);
    if (status[4]) fail("clone rejected");
    for (int copy = 0; copy < G; copy++) begin
      foreach (rows[i]) begin
        apb_write(A_TABLE_ROW, 32'(rows[i]) | 32'h1_0000 | (32'(copy) << 24));
        apb_write(A_TABLE_CMD, 32'd1);
        wait_table(status);
        check_read(A_TABLE_ENTRY, entry_word(written[0][i]), $sformatf("clone copy %0d", copy));
        check_read(A_TABLE_MINIMAL, 32'(written[0][i].minimal), "clone minimal");
      end
    end
  endtask
`endif

  // ---------------------------------------------------------------------------
  // Test: port control and status
  // ---------------------------------------------------------------------------

  task automatic test_port();
    int unsigned length;
    logic [31:0] rdata;

    link_up = '1;
    step(4);
    for (int p = 0; p < P; p++) check_read(port_address(p, O_PORT_STATUS), 32'h3, "link up");

    // Death and re-enable of port 2
    link_dead[2] = 1'b1;
    step();
    link_dead[2] = 1'b0;
    link_up[2]   = 1'b0;
    step(3);
    check_read(port_address(2, O_PORT_STATUS), 32'hC, "dead");
    apb_write(port_address(2, O_PORT_CTRL), 32'h2);
    check_read(port_address(2, O_PORT_STATUS), 32'hC, "re-enable with link down");
    link_up[2] = 1'b1;
    step(3);
    check_read(port_address(2, O_PORT_STATUS), 32'h6, "link up again, masked");
    apb_write(port_address(2, O_PORT_CTRL), 32'h2);
    check_read(port_address(2, O_PORT_STATUS), 32'h3, "re-enabled");

    // Unknown replay count, expected number, kept flag and window generation
    // are levels from the link, read-only
    for (int p = 0; p < P; p++) begin
      replay_unknown[p] = SEQ_W'($urandom);
      rx_expected[p] = SEQ_W'($urandom);
      rx_kept[p] = 1'($urandom);
      window_generation[p] = WINDOW_GEN_W'($urandom);
    end
    step();
    for (int p = 0; p < P; p++) begin
      check_read(port_address(p, O_REPLAY_UNKNOWN), {
                 8'h0, window_generation[p], 3'b0, rx_kept[p], rx_expected[p], replay_unknown[p]},
                 "replay unknown");
    end

    // A write passes the peer's expected number, known flag and quoted
    // generation to its port link for one cycle, and the levels read as before
    for (int p = 0; p < P; p++) resolve_pulses[p] = 0;
    apb_write(port_address(1, O_REPLAY_UNKNOWN), 32'h00B1_5A00);
    step(2);
    apb_write(port_address(2, O_REPLAY_UNKNOWN), 32'h0040_3300);
    step(2);
    if (resolve_generation_seen[1] !== WINDOW_GEN_W'(4'hB)
        || resolve_generation_seen[2] !== WINDOW_GEN_W'(4'h4))
      fail($sformatf("resolve writes quoted generations %h and %h, expected B and 4",
                     resolve_generation_seen[1], resolve_generation_seen[2]));
    for (int p = 0; p < P; p++) begin
      if (resolve_pulses[p] != ((p == 1 || p == 2) ? 1 : 0))
        fail($sformatf("port %0d saw %0d resolve writes", p, resolve_pulses[p]));
    end
    if (resolve_known_seen[1] !== 1'b1 || resolve_expected_seen[1] !== SEQ_W'(8'h5A))
      fail($sformatf("port 1 resolve write gave known %0d expected %h, expected 1 and 5A",
                     resolve_known_seen[1], resolve_expected_seen[1]));
    if (resolve_known_seen[2] !== 1'b0 || resolve_expected_seen[2] !== SEQ_W'(8'h33))
      fail($sformatf("port 2 resolve write gave known %0d expected %h, expected 0 and 33",
                     resolve_known_seen[2], resolve_expected_seen[2]));
    check_read(port_address(1, O_REPLAY_UNKNOWN), {
               8'h0, window_generation[1], 3'b0, rx_kept[1], rx_expected[1], replay_unknown[1]},
               "replay unknown kept");
    replay_unknown = '0;
    rx_expected = '0;
    rx_kept = '0;
    window_generation = '0;

    // Restart of port 3 lasts the stated cycles
    fork
      apb_write(port_address(3, O_PORT_CTRL), 32'h1);
      begin
        while (!restart_seen[3]) step();
        length = 0;
        while (restart_seen[3]) begin
          length++;
          step();
        end
      end
    join
    if (length != RESTART_CYCLES) fail($sformatf("restart lasted %0d cycles", length));
    apb_write(port_address(3, O_PORT_CTRL), 32'h1);
    apb_read(port_address(3, O_PORT_STATUS), rdata);
    if (rdata[4] !== 1'b1 || rdata[0] !== 1'b0) fail($sformatf("status during restart %h", rdata));
    step(RESTART_CYCLES);
    check_read(port_address(3, O_PORT_STATUS), 32'h3, "after restart");

    // Port 0 control has no effect
    apb_write(port_address(0, O_PORT_CTRL), 32'h3);
    step(2);
    if (restart_seen !== '0) fail("restart after a port 0 control write");
    check_read(port_address(0, O_PORT_STATUS), 32'h3, "port 0");

    // Disabled port
    apb_write(A_PORT_ENABLE, PORT_MASK & ~32'h10);
    check_read(port_address(4, O_PORT_STATUS), 32'h2, "disabled");
  endtask

  // ---------------------------------------------------------------------------
  // Test: in-band requests on port 0
  // ---------------------------------------------------------------------------

  function automatic flit_t make_flit(input kind_e kind, input logic [63:0] data);
    flit_t flit;
    flit.kind = kind;
    flit.data = data;
    return flit;
  endfunction

  // Builds the request and its expected response in service order
  task automatic queue_request(input logic [VC_W-1:0] vc, input logic [3:0] opcode,
                               input logic [15:0] address, input logic [31:0] wdata,
                               input bit split = 0, input logic [VC_W-1:0] other_vc = 0);
    logic       [ 7:0] tag;
    logic       [31:0] reply;
    logic       [31:0] rdata;
    bit                error;
    logic       [ 1:0] status;
    response_t         expected;
    port_flit_t        head;
    port_flit_t        tail;
    tag   = 8'($urandom());
    reply = $urandom();
    if (opcode == 4'd1 || opcode == 4'd2) begin
      model_access(opcode == 4'd2, address, wdata, rdata, error);
      status = error ? 2'd1 : 2'd0;
    end else begin
      rdata  = '0;
      status = 2'd2;
    end
    expected.head = {reply, opcode, tag, status, 2'b00, address};
    expected.tail = {32'h0, rdata};
    expected_queue[vc].push_back(expected);
    head.vc   = vc;
    head.flit = make_flit(KIND_HEAD, {$urandom(), opcode, tag, 4'h0, address});
    tail.vc   = vc;
    tail.flit = make_flit(KIND_TAIL, {reply, wdata});
    request_queue.push_back(head);
    if (split) begin
      // A malformed packet of another VC is interleaved with this request
      port_flit_t extra;
      extra.vc   = other_vc;
      extra.flit = make_flit(KIND_SINGLE, 64'(cycle));
      request_queue.push_back(extra);
    end
    request_queue.push_back(tail);
  endtask

  task automatic queue_malformed(input logic [VC_W-1:0] vc, input int unsigned shape);
    port_flit_t flit;
    flit.vc = vc;
    unique case (shape)
      0: begin
        flit.flit = make_flit(KIND_SINGLE, 64'h1);
        request_queue.push_back(flit);
      end
      1: begin
        flit.flit = make_flit(KIND_HEAD, {32'h0, 4'd1, 12'h0, A_ID});
        request_queue.push_back(flit);
        flit.flit = make_flit(KIND_BODY, 64'h0);
        request_queue.push_back(flit);
        flit.flit = make_flit(KIND_TAIL, 64'h0);
        request_queue.push_back(flit);
      end
      default: begin
        flit.flit = make_flit(KIND_HEAD, {32'h0, 4'd1, 12'h0, A_ID});
        request_queue.push_back(flit);
        flit.flit = make_flit(KIND_ERROR, 64'h0);
        request_queue.push_back(flit);
      end
    endcase
  endtask

  task automatic wait_inband_idle();
    int unsigned waited;
    bit          pending;
    waited = 0;
    do begin
      step();
      waited++;
      pending = (request_queue.size() != 0);
      for (int v = 0; v < NUM_VCS; v++) if (expected_queue[v].size() != 0) pending = 1'b1;
    end while (pending && waited < 20000);
    if (pending) fail("in-band requests not answered");
    step(4);
  endtask

  task automatic test_inband();
    logic [15:0] targets[$];
    int unsigned answered;
    int unsigned discards;
    logic [3:0] opcode;
    logic [15:0] address;
    logic [31:0] wdata;

    targets = '{
        A_SCRUB_INTERVAL,
        A_ESCAPE_WAIT,
        A_MAINT_WAIT,
        A_IRQ_ENABLE,
        A_TABLE_ROW,
        A_TABLE_MINIMAL,
        A_LINK_GROUP + 16'd4,
        A_ID,
        A_BUILD,
        A_TABLE_CMD,
        16'h000C,
        16'h0102,
        port_address(1, O_PORT_STATUS),
        A_EPOCH_COUNTERS
    };
    answered = 0;
    discards = 0;
    drain_chance = 0.2;

    for (int i = 0; i < 120; i++) begin
      logic [VC_W-1:0] vc;
      vc = VC_W'($urandom_range(NUM_VCS - 1));
      if ($urandom_range(9) == 0) begin
        queue_malformed(vc, $urandom_range(2));
        discards++;
      end else begin
        unique case ($urandom_range(
            9
        ))
          0:       opcode = 4'($urandom_range(3, 15));
          1:       opcode = 4'd0;
          2, 3, 4: opcode = 4'd2;
          default: opcode = 4'd1;
        endcase
        address = targets[$urandom_range(targets.size()-1)];
        wdata   = (address == A_TABLE_CMD) ? 32'h0 : $urandom();
        if ($urandom_range(4) == 0) begin
          queue_request(vc, opcode, address, wdata, 1'b1, vc + 1'b1);
          discards++;
        end else begin
          queue_request(vc, opcode, address, wdata);
        end
        answered++;
      end
      if ($urandom_range(3) == 0) wait_inband_idle();
    end
    wait_inband_idle();

    for (int v = 0; v < NUM_VCS; v++) begin
      if (credited[v] != taken[v])
        fail($sformatf("vc %0d: %0d flits taken, %0d credits", v, taken[v], credited[v]));
    end
    if (responses != answered) fail($sformatf("%0d responses, expected %0d", responses, answered));
    check_read(A_INBAND_REQUESTS, 32'(answered), "requests answered");
    check_read(A_INBAND_DISCARDS, 32'(discards), "packets discarded");
    check_read(A_INBAND_STATUS, 32'h1, "in-band idle");
    foreach (targets[i]) begin
      if (kind_of.exists(targets[i]) && kind_of[targets[i]] == K_RW) begin
        check_read(targets[i], model[targets[i]], "after in-band writes");
      end
    end

    // Requests back to back with every response credit returned at once
    drain_chance = 1.0;
    wait_inband_idle();
    response_cycles.delete();
    for (int i = 0; i < 16; i++) queue_request(VC_W'(1), 4'd1, A_ID, 32'h0);
    wait_inband_idle();
    if (response_cycles.size() != 16) fail("back-to-back requests not all answered");
    begin
      int unsigned shortest;
      int unsigned longest;
      shortest = '1;
      longest  = 0;
      for (int i = 1; i < response_cycles.size(); i++) begin
        int unsigned gap;
        gap = response_cycles[i] - response_cycles[i-1];
        if (gap < shortest) shortest = gap;
        if (gap > longest) longest = gap;
      end
      $display("FIGURE mgmt_inband_interval %0d to %0d cycles between responses", shortest,
               longest);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test: upsets in voted and coded state
  // ---------------------------------------------------------------------------

  // One copy of a voted register, or one bit of a coded counter, is flipped
  // at a falling edge and released, so the flip lasts until the next edge.
  localparam int GROUP_APB = 0;
  localparam int GROUP_ENGINE = 1;
  localparam int GROUP_REGISTERS = 2;
  localparam int GROUP_INBAND = 3;
  localparam int GROUP_SEQUENCER = 4;
  localparam int GROUP_EVENTS = 5;
  localparam int GROUP_PORT_COUNTER = 6;
  localparam int GROUP_GLOBAL_COUNTER = 7;
  localparam int UPSET_GROUPS = 8;

  event          flip_event;
  int            flip_group;
  int            flip_port;
  int            flip_word;
  int            flip_copy;
  int            flip_bit;
  logic [4095:0] flip_value;
  bit            flip_enable;
  int            flips;
  int            flips_in_group[UPSET_GROUPS];

  `define MGMT_TB_FLIP(TARGET) \
    begin \
      flip_value = 4096'(TARGET) ^ (4096'(1) << (flip_bit % $bits(TARGET))); \
      force TARGET = flip_value[$bits(TARGET)-1:0]; \
      #1; \
      release TARGET; \
    end

  `define MGMT_TB_FLIP_COPY(BASE) \
    case (flip_copy) \
      0: `MGMT_TB_FLIP(BASE.copy_q[0]) \
      1: `MGMT_TB_FLIP(BASE.copy_q[1]) \
      default: `MGMT_TB_FLIP(BASE.copy_q[2]) \
    endcase

  `define MGMT_TB_FLIP_CODE(BASE) \
    if (flip_copy == 0) `MGMT_TB_FLIP(BASE.data_q) \
    else `MGMT_TB_FLIP(BASE.check_q)

  for (genvar p = 0; p < P; p++) begin : g_flip_port
    for (genvar w = 2; w <= 29; w++) begin : g_flip_word
      always @(flip_event) begin
        if (flip_group == GROUP_PORT_COUNTER && flip_port == p && flip_word == w)
          `MGMT_TB_FLIP_CODE(u_mgmt.u_counters.g_port[p].g_word[w].g_counter.u_counter)
      end
    end
  end

  for (genvar k = 0; k < 3; k++) begin : g_flip_global
    always @(flip_event) begin
      if (flip_group == GROUP_GLOBAL_COUNTER && flip_word == k)
        `MGMT_TB_FLIP_CODE(u_mgmt.u_counters.g_global[k].u_counter)
    end
  end

  always @(flip_event) begin
    unique case (flip_group)
      GROUP_APB:       `MGMT_TB_FLIP_COPY(u_mgmt.u_engine.u_apb)
      GROUP_ENGINE:    `MGMT_TB_FLIP_COPY(u_mgmt.u_engine.u_pipeline)
      GROUP_REGISTERS: `MGMT_TB_FLIP_COPY(u_mgmt.u_regs.u_registers)
      GROUP_INBAND:    `MGMT_TB_FLIP_COPY(u_mgmt.u_inband.u_state)
      GROUP_SEQUENCER: `MGMT_TB_FLIP_COPY(u_mgmt.u_table.u_sequencer)
      GROUP_EVENTS:    `MGMT_TB_FLIP_COPY(u_mgmt.u_counters.u_events)
      default:         ;
    endcase
  end

  initial begin
    forever begin
      @(negedge clk);
      if (flip_enable && rst_n) begin
        repeat ($urandom_range(3, 30)) @(negedge clk);
        if (flip_enable && rst_n) begin
          flip_group = $urandom_range(UPSET_GROUPS - 1);
          flip_port = $urandom_range(P - 1);
          flip_word = (flip_group == GROUP_GLOBAL_COUNTER) ? $urandom_range(2) :
              $urandom_range(2, 29);
          flip_copy = (flip_group >= GROUP_PORT_COUNTER) ? $urandom_range(1) : $urandom_range(2);
          flip_bit = $urandom_range(1 << 30);
          flips++;
          flips_in_group[flip_group]++;
          ->flip_event;
        end
      end
    end
  end

  // Counter traffic, in-band requests and table commands run as in their own
  // tests, with flips throughout. Every flip is repaired and counted once.
  task automatic test_upset();
    flip_enable = 1'b1;
    test_inband();
`ifndef HMK_MGMT_REAL_TABLE
    test_table();
`endif
    density   = 0.08;
    events_on = 1'b1;
    step(3000);
    events_on = 1'b0;
    step(4);
    check_all_counters("traffic with upsets");
    flip_enable = 1'b0;
    step(10);
    $display("flips %0d, per group %p", flips, flips_in_group);
    check_read(A_VOTE_CORRECTED, 32'(flips), "one correction per flip");
    for (int g = 0; g < UPSET_GROUPS; g++) begin
      if (flips_in_group[g] == 0) fail($sformatf("no flip in group %0d", g));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test: repair pulses from the other units
  // ---------------------------------------------------------------------------

  localparam int unsigned OUTSIDE_SOURCES = 1 + 2 * P;

  bit                                repair_on;
  int unsigned                       repair_cycles;
  logic        [OUTSIDE_SOURCES-1:0] repair_pattern;

  assign {outq_vote_corrected, link_vote_corrected, switch_vote_corrected} = repair_pattern;

  // Any number of sources in one cycle counts as one repaired cycle
  always @(negedge clk) begin
    if (repair_on) begin
      int unsigned pick;
      pick = $urandom_range(99);
      if (pick < 55) begin
        repair_pattern = '0;
      end else if (pick < 80) begin
        repair_pattern = OUTSIDE_SOURCES'(1) << $urandom_range(OUTSIDE_SOURCES - 1);
      end else if (pick < 95) begin
        for (int i = 0; i < OUTSIDE_SOURCES; i++) repair_pattern[i] = $urandom_range(1);
      end else begin
        repair_pattern = '1;
      end
      if (repair_pattern != '0) repair_cycles++;
    end
  end

  task automatic pulse_source(input int unsigned source);
    @(negedge clk);
    repair_pattern = OUTSIDE_SOURCES'(1) << source;
    @(negedge clk);
    repair_pattern = '0;
  endtask

  task automatic test_repair();
    logic [31:0] expected;

    check_read(A_VOTE_CORRECTED, 32'd0, "after reset");

    // Each source alone
    expected = 0;
    for (int i = 0; i < OUTSIDE_SOURCES; i++) begin
      pulse_source(i);
      step(6);
      expected++;
      check_read(A_VOTE_CORRECTED, expected, $sformatf("source %0d", i));
    end

    // Two pulses of one source in consecutive cycles
    @(negedge clk);
    repair_pattern = OUTSIDE_SOURCES'(1) << P;
    @(negedge clk);
    @(negedge clk);
    repair_pattern = '0;
    step(6);
    expected += 2;
    check_read(A_VOTE_CORRECTED, expected, "consecutive cycles");

    // A voted copy in hmk_fault, the remaining source
    begin
      cfg_t value;
      value = cfg_bus.cfg;
      value.maint_wait[0] = ~value.maint_wait[0];
      force u_fault.u_config.copy_q[2] = value;
      #3;
      release u_fault.u_config.copy_q[2];
    end
    step(6);
    expected++;
    check_read(A_VOTE_CORRECTED, expected, "hmk_fault copy");

    // Random patterns, many sources per cycle
    apb_write(A_VOTE_CORRECTED, 32'd0);
    check_read(A_VOTE_CORRECTED, 32'd0, "after clear");
    repair_cycles = 0;
    repair_on = 1'b1;
    step(4000);
    repair_on = 1'b0;
    @(negedge clk);
    repair_pattern = '0;
    step(6);
    $display("repaired cycles %0d", repair_cycles);
    check_read(A_VOTE_CORRECTED, 32'(repair_cycles), "random patterns");

  endtask

  // ---------------------------------------------------------------------------
  // Test: APB and in-band requests meeting on one register
  // ---------------------------------------------------------------------------

  task automatic test_order();
    logic [31:0] inband_value;
    logic [31:0] apb_value;
    logic [31:0] rdata;
    int          distance;
    int          seen         [int];
    drain_chance = 0.5;

    for (int trial = 0; trial < 14; trial++) begin
      response_t  expected;
      port_flit_t head;
      port_flit_t tail;
      inband_value = 32'h1000 + 32'(trial);
      apb_value    = 32'h2000 + 32'(trial);
      expected.head = {32'hCAFE_0000 | 32'(trial), 4'd2, 8'(trial), 2'd0, 2'b00, A_SCRUB_INTERVAL};
      expected.tail = 64'h0;
      expected_queue[0].push_back(expected);
      head.vc = 2'd0;
      head.flit = make_flit(KIND_HEAD, {32'h0, 4'd2, 8'(trial), 4'h0, A_SCRUB_INTERVAL});
      tail.vc = 2'd0;
      tail.flit = make_flit(KIND_TAIL, {32'hCAFE_0000 | 32'(trial), inband_value});
      tail_cycle = 0;
      fork
        begin
          step(4);
          request_queue.push_back(head);
          request_queue.push_back(tail);
        end
        begin
          step(trial / 2);
          apb_write(A_SCRUB_INTERVAL, apb_value);
        end
      join
      wait_inband_idle();

      // The later arrival wins, and APB is first on a tie
      distance = int'(accept_cycle) - int'(tail_cycle + 1);
      seen[distance] = 1;
      apb_read(A_SCRUB_INTERVAL, rdata);
      if (distance > 0 && rdata !== apb_value)
        fail($sformatf("distance %0d: in-band first, read %h", distance, rdata));
      if (distance <= 0 && rdata !== inband_value)
        fail($sformatf("distance %0d: APB first, read %h", distance, rdata));
    end
    if (!seen.exists(0) || !seen.exists(1) || !seen.exists(-1))
      fail("arrival distances -1, 0 and 1 not all reached");
  endtask

  // ---------------------------------------------------------------------------
  // Test: APB reset alone in mid-access
  // ---------------------------------------------------------------------------

  task automatic test_apb_reset();
    logic [31:0] value;
    logic [31:0] rdata;
    logic [31:0] expected;
    int unsigned first_access;
    int unsigned reset_cycle;

    link_up   = '1;
    density   = 0.02;
    events_on = 1'b1;
    apb_write(A_SCRUB_INTERVAL, 32'd111);
    expected = 32'd111;

    for (int trial = 0; trial < 8; trial++) begin
      value = 32'd200 + 32'(trial);

      // Setup, then the access phase until the reset
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = 1'b1;
      paddr   = A_SCRUB_INTERVAL;
      pwdata  = value;
      step();
      penable      = 1'b1;
      first_access = cycle;
      step(trial);
      reset_cycle  = cycle;
      apb_direct_n = 1'b0;
      psel         = 1'b0;
      penable      = 1'b0;
      for (int c = 0; c < 3; c++) begin
        #1;
        if (pready !== 1'b0) fail("pready high during APB reset");
        step();
      end

      // Access in the first cycle after the reset
      apb_direct_n = 1'b1;
      if (reset_cycle > first_access) expected = value;
      apb_read(A_SCRUB_INTERVAL, rdata);
      if (rdata !== expected)
        fail($sformatf(
             "reset %0d cycles into access: read %0d, expected %0d", trial, rdata, expected));
      check_waits("access after APB reset");
    end

    // Forwarding and counting went on meanwhile
    events_on = 1'b0;
    step(4);
    check_all_counters("across APB resets");
    for (int p = 1; p < P; p++)
      check_read(port_address(p, O_PORT_STATUS), 32'h3, "ports after APB reset");
    check_read(A_PACKET_TIMEOUT, 32'd2048, "config after APB reset");
  endtask

  // ---------------------------------------------------------------------------
  // Test: host leaves its access as the APB reset pin falls
  // ---------------------------------------------------------------------------

  // Phase 0 is the setup cycle and phase k the k-th access cycle, the last
  // one being the cycle that completes an undisturbed access
  localparam int unsigned ACCESS_CYCLES = WAIT_STATES + 1;
  localparam int unsigned PIN_LOW_CYCLES = 4;
  localparam int unsigned RESET_ENTRY = 3;
  localparam int unsigned RESET_EXIT = 2;

  // The pin falls in the given phase, and the host drops PSEL and PENABLE in
  // that cycle. The access was accepted when its first access cycle came
  // before the fall, and then a write still takes effect. The host starts
  // its next access in the first cycle with the pin high again.
  task automatic leave_access(input bit write, input int unsigned phase, input logic [31:0] value,
                              inout logic [31:0] expected);
    logic  [31:0] rdata;
    bit           error;
    string        what;
    what = $sformatf("%s left in phase %0d", write ? "write" : "read", phase);

    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = write ? A_ESCAPE_WAIT : A_SCRUB_INTERVAL;
    pwdata  = value;
    for (int k = 0; k < phase; k++) begin
      step();
      penable = 1'b1;
    end

    apb_pin_n = 1'b0;
    psel      = 1'b0;
    penable   = 1'b0;
    for (int c = 0; c < PIN_LOW_CYCLES; c++) begin
      #1;
      if (c >= RESET_ENTRY && pready !== 1'b0) fail($sformatf("%s: pready high in reset", what));
      step();
    end
    if (write && phase >= 2) expected = value;

    apb_pin_n = 1'b1;
    fork
      apb(1'b0, A_ESCAPE_WAIT, '0, rdata, error);
      for (int c = 0; c < RESET_EXIT; c++) begin
        #1;
        if (pready !== 1'b0) fail($sformatf("%s: pready high before the reset ends", what));
        step();
      end
    join
    if (error !== 1'b0) fail($sformatf("%s: pslverr on the next access", what));
    if (rdata !== expected)
      fail($sformatf("%s: next access read %0d, expected %0d", what, rdata, expected));
    step(8);
  endtask

  task automatic test_apb_leave();
    logic [31:0] expected;
    link_up = '1;
    apb_write(A_SCRUB_INTERVAL, 32'd777);
    apb_write(A_ESCAPE_WAIT, 32'd50);
    expected = 32'd50;
    for (int phase = 0; phase <= ACCESS_CYCLES; phase++) begin
      leave_access(1'b1, phase, 32'd300 + 32'(phase), expected);
      leave_access(1'b0, phase, '0, expected);
    end
    check_read(A_SCRUB_INTERVAL, 32'd777, "after the left accesses");
    check_waits("access after the left accesses");
  endtask

  // ---------------------------------------------------------------------------
  // Test: core reset alone in mid-access
  // ---------------------------------------------------------------------------

  task automatic test_core_reset();
    logic [31:0] rdata;
    int unsigned waits;

    link_up   = '1;
    density   = 0.05;
    events_on = 1'b1;
    apb_write(A_SCRUB_INTERVAL, 32'd123);
    apb_write(A_IRQ_ENABLE, 32'h7F);
    apb_write(A_TABLE_ROW, 32'd5);
    apb_write(port_address(2, O_PORT_CTRL), 32'h1);
    step(50);

    // Quiet the event inputs so that the model can drop what the reset clears
    events_on = 1'b0;
    step(3);

    // A write of ESCAPE_WAIT in progress when the core reset comes
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = A_ESCAPE_WAIT;
    pwdata  = 32'h55;
    step();
    penable = 1'b1;
    step(2);
    rst_n = 1'b0;
    for (int c = 0; c < 4; c++) begin
      #1;
      if (pready !== 1'b0) fail("pready high during core reset");
      step();
    end
    rst_n = 1'b1;
    waits = 0;
    while (!pready && waits < 100) begin
      step();
      waits++;
    end
    if (waits != WAIT_STATES)
      fail($sformatf("access after core reset took %0d wait states", waits));
    if (pslverr !== 1'b0) fail("pslverr on the access served after reset");
    step();
    psel    = 1'b0;
    penable = 1'b0;

    // Everything but the served write is back at reset values
    check_read(A_ESCAPE_WAIT, 32'h55, "write served after reset");
    check_read(A_SCRUB_INTERVAL, 32'd1024, "config reset");
    check_read(A_IRQ_ENABLE, 32'h0, "irq enable reset");
    check_read(A_TABLE_ROW, 32'h0, "table row reset");
    check_read(A_IRQ_STATUS, 32'h0, "irq status reset");
    check_all_counters("after core reset");
    if (restart_seen !== '0) fail("restart survives core reset");

    // Access in the first cycle after a second core reset
    rst_n = 1'b0;
    step(3);
    rst_n = 1'b1;
    check_read(A_ID, 32'h484D_4B52, "first cycle after core reset");
    check_waits("first access after core reset");
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    errors         = 0;
    cycle          = 0;
    events_on      = 1'b0;
    manual_events  = 1'b0;
    flush_request  = '0;
    flip_enable    = 1'b0;
    flips          = 0;
    repair_on      = 1'b0;
    repair_pattern = '0;
    density        = 0.0;
    drain_chance   = 0.5;
    responses      = 0;
    tail_cycle     = 0;
    for (int v = 0; v < NUM_VCS; v++) begin
      taken[v]    = 0;
      credited[v] = 0;
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "mgmt_regs";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    rst_n          = 1'b0;
    apb_direct_n   = 1'b0;
    apb_pin_n      = 1'b1;
    psel           = 1'b0;
    penable        = 1'b0;
    pwrite         = 1'b0;
    paddr          = '0;
    pwdata         = '0;
    link_up        = '0;
    link_dead      = '0;
    replay_unknown = '0;
    rx_expected    = '0;
    rx_kept        = '0;
    window_generation = '0;
    clear_events();
    clear_models();
    build_map();
    step(5);
    rst_n        = 1'b1;
    apb_direct_n = 1'b1;

    unique case (test_name)
      "mgmt_regs":       test_regs();
      "mgmt_counters":   test_counters();
      "mgmt_irq":        test_irq();
`ifndef HMK_MGMT_REAL_TABLE
      "mgmt_table":      test_table();
`else
      "mgmt_table_real": test_table_real();
`endif
      "mgmt_port":       test_port();
      "mgmt_inband":     test_inband();
      "mgmt_order":      test_order();
      "mgmt_apb_reset":  test_apb_reset();
      "mgmt_apb_leave":  test_apb_leave();
      "mgmt_core_reset": test_core_reset();
      "mgmt_repair":     test_repair();
`ifndef HMK_MGMT_REAL_TABLE
      "mgmt_upset":      test_upset();
`endif
      default:           fail($sformatf("unknown test %s", test_name));
    endcase

    step(5);
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %0d errors", test_name, errors);
      $fatal(1);
    end
  end

endmodule
