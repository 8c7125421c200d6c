// =============================================================================
// hmk_mgmt.sv
// APB slave, register decode and management engine
// =============================================================================

module hmk_mgmt
  import hmk_pkg::*;
(
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                apb_rst_n,
    input  logic                                                psel,
    input  logic                                                penable,
    input  logic                                                pwrite,
    input  logic                    [          15:0]            paddr,
    input  logic                    [          31:0]            pwdata,
    output logic                    [          31:0]            prdata,
    output logic                                                pready,
    output logic                                                pslverr,
    output logic                                                irq,
    input  link_events_t            [ NUM_PORTS-1:0]            link_events,
    input  inbuf_events_t           [ NUM_PORTS-1:0]            inbuf_events,
    input  route_events_t           [ NUM_PORTS-1:0]            route_events,
    input  outq_events_t            [ NUM_PORTS-1:0]            outq_events,
    input  table_events_t           [NUM_GROUPS-1:0]            table_events,
           hmk_table_access_if.mgmt                             table_access   [NUM_GROUPS],
           hmk_cfg_if.unit                                      cfg,
    output logic                                                cfg_we,
    output cfg_t                                                cfg_wmask,
    output cfg_t                                                cfg_wdata,
    output logic                    [ NUM_PORTS-1:0]            port_restart,
    output logic                    [ NUM_PORTS-1:0]            port_reenable,
    input  logic                    [ NUM_PORTS-1:0]            port_masked,
    input  logic                    [ NUM_PORTS-1:0]            port_dead,
    input  logic                    [ NUM_PORTS-1:0]            port_up,
    input  logic                    [ NUM_PORTS-1:0]            port_restarting,
    input  logic                                                vote_corrected,
    input  logic                    [ NUM_PORTS-1:0][SEQ_W-1:0] replay_unknown,
           hmk_flit_if.source                                   response,
           hmk_credit_if.sink                                   response_credit,
           hmk_txq_if.sink                                      request,
           hmk_credit_if.source                                 request_credit
);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------

  localparam int unsigned WORD_W = 32;
  localparam int unsigned PORT_WORDS = 32;
  localparam int unsigned TABLE_COUNTERS = 4;
  localparam int unsigned GLOBAL_COUNTERS = 3;
  localparam int unsigned EPOCH_COUNTERS = 4;
  localparam int unsigned IRQ_W = 7;
  localparam int unsigned READ_GROUPS = (NUM_PORTS + 7) / 8;
  localparam int unsigned READ_GROUP_W = (READ_GROUPS > 1) ? $clog2(READ_GROUPS) : 1;

  localparam logic [WORD_W-1:0] ID_VALUE = 32'h484D_4B52;
  localparam logic [WORD_W-1:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [WORD_W-1:0] BUILD_VALUE = {
    16'(TABLE_ROWS), 4'(NUM_GROUPS), 4'(NUM_VCS), 8'(NUM_PORTS)
  };

  // Port block words
  localparam logic [4:0] W_CTRL = 5'd0;
  localparam logic [4:0] W_STATUS = 5'd1;
  localparam logic [4:0] W_REPLAY_UNKNOWN = 5'd30;

  // Interrupt causes
  localparam int unsigned IRQ_LINK_DEATH = 0;
  localparam int unsigned IRQ_PORT_MASKED = 1;
  localparam int unsigned IRQ_FLUSH = 2;
  localparam int unsigned IRQ_UNCORRECTABLE = 3;
  localparam int unsigned IRQ_TRUNCATION = 4;
  localparam int unsigned IRQ_TABLE_DONE = 5;
  localparam int unsigned IRQ_CLONE_DONE = 6;

  // Global counters
  localparam int unsigned G_VOTE_CORRECTED = 0;
  localparam int unsigned G_INBAND_REQUESTS = 1;
  localparam int unsigned G_INBAND_DISCARDS = 2;

  typedef enum logic [4:0] {
    REG_NONE,
    REG_ID,
    REG_VERSION,
    REG_BUILD,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_VOTE_CORRECTED,
    REG_INBAND_STATUS,
    REG_INBAND_REQUESTS,
    REG_INBAND_DISCARDS,
    REG_PORT_ENABLE,
    REG_EDGE_PORT,
    REG_PACKET_TIMEOUT,
    REG_HEARTBEAT_PERIOD,
    REG_ESCAPE_WAIT,
    REG_COST_SHIFT,
    REG_NONMINIMAL_BIAS,
    REG_SCRUB_INTERVAL,
    REG_MAINT_WAIT,
    REG_ACTIVE_EPOCH,
    REG_VC0_HOLD,
    REG_LINK_GROUP,
    REG_TABLE_ROW,
    REG_TABLE_ENTRY,
    REG_TABLE_MINIMAL,
    REG_TABLE_NONMINIMAL,
    REG_TABLE_CMD,
    REG_TABLE_STATUS,
    REG_TABLE_COUNTER,
    REG_EPOCH_COUNTER,
    REG_PORT
  } register_e;

  typedef struct packed {
    register_e  target;
    logic [4:0] index;
    logic [4:0] port;
    logic [4:0] word;
    logic       error;
  } decode_t;

  typedef enum logic {
    SOURCE_APB,
    SOURCE_INBAND
  } source_e;

  typedef struct packed {
    logic              issued;
    logic              ready;
    logic              error;
    logic [WORD_W-1:0] rdata;
  } apb_state_t;

  typedef struct packed {
    logic                               inband_older;
    logic                               accept_valid;
    source_e                            accept_source;
    logic                               accept_write;
    logic [15:0]                        accept_address;
    logic [WORD_W-1:0]                  accept_wdata;
    logic                               decode_valid;
    source_e                            decode_source;
    logic                               decode_write;
    decode_t                            decode;
    logic [WORD_W-1:0]                  wdata;
    logic                               read_valid;
    source_e                            read_source;
    logic                               read_error;
    logic                               read_port;
    logic [READ_GROUP_W-1:0]            read_group;
    logic [WORD_W-1:0]                  global_rdata;
    logic [READ_GROUPS-1:0][WORD_W-1:0] group_rdata;
  } engine_state_t;

  typedef struct packed {
    logic [DEST_W-1:0]    table_row;
    logic                 table_epoch;
    logic [1:0]           table_copy;
    route_entry_t         table_entry;
    logic [IRQ_W-1:0]     irq_enable;
    logic [IRQ_W-1:0]     irq_status;
    logic                 irq;
    logic [NUM_PORTS-1:0] masked;
  } register_state_t;

  function automatic decode_t decode(input logic [15:0] address, input logic write);
    decode_t result;
    logic    read_only;
    result.target = REG_NONE;
    result.index  = address[6:2];
    result.port   = address[11:7];
    result.word   = address[6:2];
    result.error  = 1'b0;

    if (address[1:0] == 2'b00 && address[15:12] == 4'h1) begin
      if (32'(address[11:7]) < NUM_PORTS && address[6:2] <= W_REPLAY_UNKNOWN) begin
        result.target = REG_PORT;
      end
    end else if (address[1:0] == 2'b00 && address[15:12] == 4'h0) begin
      unique casez (address[11:0])
        12'h000: result.target = REG_ID;
        12'h004: result.target = REG_VERSION;
        12'h008: result.target = REG_BUILD;
        12'h010: result.target = REG_IRQ_STATUS;
        12'h014: result.target = REG_IRQ_ENABLE;
        12'h018: result.target = REG_VOTE_CORRECTED;
        12'h020: result.target = REG_INBAND_STATUS;
        12'h024: result.target = REG_INBAND_REQUESTS;
        12'h028: result.target = REG_INBAND_DISCARDS;
        12'h100: result.target = REG_PORT_ENABLE;
        12'h104: result.target = REG_EDGE_PORT;
        12'h108: result.target = REG_PACKET_TIMEOUT;
        12'h10C: result.target = REG_HEARTBEAT_PERIOD;
        12'h110: result.target = REG_ESCAPE_WAIT;
        12'h114: result.target = REG_COST_SHIFT;
        12'h118: result.target = REG_NONMINIMAL_BIAS;
        12'h11C: result.target = REG_SCRUB_INTERVAL;
        12'h120: result.target = REG_MAINT_WAIT;
        12'h124: result.target = REG_ACTIVE_EPOCH;
        12'h128: result.target = REG_VC0_HOLD;
        12'b0001_1???_??00: begin
          if (32'(address[6:2]) < NUM_PORTS) result.target = REG_LINK_GROUP;
        end
        12'h200: result.target = REG_TABLE_ROW;
        12'h204: result.target = REG_TABLE_ENTRY;
        12'h208: result.target = REG_TABLE_MINIMAL;
        12'h20C: result.target = REG_TABLE_NONMINIMAL;
        12'h210: result.target = REG_TABLE_CMD;
        12'h214: result.target = REG_TABLE_STATUS;
        12'b0010_10??_??00: begin
          result.index = {1'b0, address[5:2]};
          if (32'(address[5:4]) < NUM_GROUPS) result.target = REG_TABLE_COUNTER;
        end
        12'b0011_000?_??00: begin
          result.index  = {2'b00, address[4:2]};
          result.target = REG_EPOCH_COUNTER;
        end
        default: ;
      endcase
    end

    unique case (result.target)
      REG_ID, REG_VERSION, REG_BUILD, REG_INBAND_STATUS, REG_TABLE_STATUS, REG_EPOCH_COUNTER: begin
        read_only = 1'b1;
      end
      REG_PORT: read_only = (result.word == W_STATUS) || (result.word == W_REPLAY_UNKNOWN);
      default:  read_only = 1'b0;
    endcase

    result.error = (result.target == REG_NONE) || (write && read_only);
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  apb_state_t                                                            apb_q;
  apb_state_t                                                            apb_d;
  engine_state_t                                                         engine_q;
  engine_state_t                                                         engine_d;
  register_state_t                                                       registers_q;
  register_state_t                                                       registers_d;
  logic                                                                  apb_mismatch;
  logic                                                                  engine_mismatch;
  logic                                                                  registers_mismatch;
  logic                                                                  inband_mismatch;
  logic                                                                  table_mismatch;
  logic                                                                  upset_corrected;

  logic                                                                  apb_request;
  logic                                                                  apb_issued_q;
  logic                                                                  apb_ready_q;
  logic                                                                  apb_error_q;
  logic            [         WORD_W-1:0]                                 apb_rdata_q;

  logic                                                                  inband_req;
  logic                                                                  inband_write;
  logic            [               15:0]                                 inband_address;
  logic            [         WORD_W-1:0]                                 inband_wdata;
  logic                                                                  inband_served;
  logic                                                                  inband_discarded;
  logic                                                                  inband_busy;
  logic                                                                  inband_older_q;

  logic                                                                  engine_free;
  logic                                                                  grant_apb;
  logic                                                                  grant_inband;

  logic                                                                  accept_valid_q;
  source_e                                                               accept_source_q;
  logic                                                                  accept_write_q;
  logic            [               15:0]                                 accept_address_q;
  logic            [         WORD_W-1:0]                                 accept_wdata_q;

  logic                                                                  decode_valid_q;
  source_e                                                               decode_source_q;
  logic                                                                  decode_write_q;
  decode_t                                                               decode_q;
  logic            [         WORD_W-1:0]                                 wdata_q;

  logic                                                                  read_valid_q;
  source_e                                                               read_source_q;
  logic                                                                  read_error_q;
  logic                                                                  read_port_q;
  logic            [   READ_GROUP_W-1:0]                                 read_group_q;
  logic            [         WORD_W-1:0]                                 global_rdata;
  logic            [         WORD_W-1:0]                                 global_rdata_q;
  logic            [    READ_GROUPS-1:0][        WORD_W-1:0]             group_rdata_q;
  logic            [         WORD_W-1:0]                                 final_rdata;
  logic                                                                  done_apb;
  logic                                                                  done_inband;

  logic                                                                  write_strobe;
  logic                                                                  unused_wdata;
  register_e                                                             write_register;

  logic            [      NUM_PORTS-1:0][    PORT_WORDS-1:0][WORD_W-1:0] port_count;
  logic            [      NUM_PORTS-1:0][    PORT_WORDS-1:0][WORD_W-1:0] port_words;
  logic            [     NUM_GROUPS-1:0][TABLE_COUNTERS-1:0][WORD_W-1:0] table_count;
  logic            [GLOBAL_COUNTERS-1:0][        WORD_W-1:0]             global_count;
  logic            [                1:0][EPOCH_COUNTERS-1:0][WORD_W-1:0] epoch_count;
  logic            [      NUM_PORTS-1:0][    PORT_WORDS-1:0]             port_clear;
  logic            [     NUM_GROUPS-1:0][TABLE_COUNTERS-1:0]             table_clear;
  logic            [GLOBAL_COUNTERS-1:0]                                 global_clear;

  logic            [          IRQ_W-1:0]                                 irq_status_q;
  logic            [          IRQ_W-1:0]                                 irq_enable_q;
  logic            [          IRQ_W-1:0]                                 irq_cause;
  logic            [          IRQ_W-1:0]                                 irq_clear;
  logic                                                                  irq_q;
  logic            [      NUM_PORTS-1:0]                                 masked_q;
  logic                                                                  cause_link_death;
  logic                                                                  cause_flush;
  logic                                                                  cause_uncorrectable;
  logic                                                                  cause_truncation;

  logic            [         DEST_W-1:0]                                 table_row_q;
  logic                                                                  table_epoch_q;
  logic            [                1:0]                                 table_copy_q;
  route_entry_t                                                          table_entry_q;
  logic                                                                  table_start;
  logic                                                                  table_busy;
  logic                                                                  table_done;
  logic                                                                  table_corrected;
  logic                                                                  table_uncorrectable;
  logic                                                                  table_rejected;
  logic                                                                  table_clone_active;
  logic                                                                  table_rdata_load;
  route_entry_t                                                          table_rdata;
  logic                                                                  table_finish;
  logic                                                                  table_clone_finish;

  // ---------------------------------------------------------------------------
  // APB slave
  // ---------------------------------------------------------------------------

  // The access phase is taken as the request. The core reset also clears
  // this state, so an access caught by it is served again afterwards.
  assign apb_request = psel && penable && !apb_issued_q && !apb_ready_q && apb_rst_n;

  always_comb begin
    apb_d       = apb_q;
    apb_d.ready = 1'b0;
    if (grant_apb) begin
      apb_d.issued = 1'b1;
    end
    if (done_apb && apb_issued_q) begin
      apb_d.issued = 1'b0;
      apb_d.ready  = 1'b1;
      apb_d.error  = read_error_q;
      apb_d.rdata  = final_rdata;
    end
  end

  hmk_tmr_reg #(
      .WIDTH      ($bits(apb_state_t)),
      .RESET_VALUE('0)
  ) u_apb (
      .clk     (clk),
      .rst_n   (rst_n && apb_rst_n),
      .we      (1'b1),
      .d       (apb_d),
      .q       (apb_q),
      .mismatch(apb_mismatch)
  );

  assign apb_issued_q = apb_q.issued;
  assign apb_ready_q = apb_q.ready;
  assign apb_error_q = apb_q.error;
  assign apb_rdata_q = apb_q.rdata;

  assign pready = apb_ready_q && rst_n && apb_rst_n;
  assign pslverr = apb_error_q;
  assign prdata = apb_rdata_q;

  // ---------------------------------------------------------------------------
  // Arbitration
  // ---------------------------------------------------------------------------

  // One access at a time, oldest source first, APB on a tie
  assign engine_free = !accept_valid_q && !decode_valid_q && !read_valid_q;
  assign grant_apb = engine_free && apb_request && (!inband_req || !inband_older_q);
  assign grant_inband = engine_free && inband_req && !grant_apb;

  assign engine_d.inband_older = (inband_req && !grant_inband)
      && (inband_older_q || !(apb_request && !grant_apb));

  // ---------------------------------------------------------------------------
  // Engine: accept, decode, execute and read
  // ---------------------------------------------------------------------------

  always_comb begin
    engine_d.accept_valid   = grant_apb || grant_inband;
    engine_d.accept_source  = accept_source_q;
    engine_d.accept_write   = accept_write_q;
    engine_d.accept_address = accept_address_q;
    engine_d.accept_wdata   = accept_wdata_q;
    if (grant_apb) begin
      engine_d.accept_source  = SOURCE_APB;
      engine_d.accept_write   = pwrite;
      engine_d.accept_address = paddr;
      engine_d.accept_wdata   = pwdata;
    end else if (grant_inband) begin
      engine_d.accept_source  = SOURCE_INBAND;
      engine_d.accept_write   = inband_write;
      engine_d.accept_address = inband_address;
      engine_d.accept_wdata   = inband_wdata;
    end

    engine_d.decode_valid  = accept_valid_q;
    engine_d.decode_source = decode_source_q;
    engine_d.decode_write  = decode_write_q;
    engine_d.decode        = decode_q;
    engine_d.wdata         = wdata_q;
    if (accept_valid_q) begin
      engine_d.decode_source = accept_source_q;
      engine_d.decode_write  = accept_write_q;
      engine_d.decode        = decode(accept_address_q, accept_write_q);
      engine_d.wdata         = accept_wdata_q;
    end

    engine_d.read_valid   = decode_valid_q;
    engine_d.read_source  = read_source_q;
    engine_d.read_error   = read_error_q;
    engine_d.read_port    = read_port_q;
    engine_d.read_group   = read_group_q;
    engine_d.global_rdata = global_rdata_q;
    engine_d.group_rdata  = group_rdata_q;
    if (decode_valid_q) begin
      engine_d.read_source  = decode_source_q;
      engine_d.read_error   = decode_q.error;
      engine_d.read_port    = (decode_q.target == REG_PORT);
      engine_d.read_group   = READ_GROUP_W'(decode_q.port >> 3);
      engine_d.global_rdata = global_rdata;
      for (int g = 0; g < READ_GROUPS; g++) begin
        engine_d.group_rdata[g] = port_words[g*8+int'(decode_q.port[2:0])][decode_q.word];
      end
    end
  end

  // Address, data and decode are voted with the valid bits, because a flip
  // in any of them would write the wrong register.
  hmk_tmr_reg #(
      .WIDTH      ($bits(engine_state_t)),
      .RESET_VALUE('0)
  ) u_engine (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (engine_d),
      .q       (engine_q),
      .mismatch(engine_mismatch)
  );

  assign inband_older_q   = engine_q.inband_older;
  assign accept_valid_q   = engine_q.accept_valid;
  assign accept_source_q  = engine_q.accept_source;
  assign accept_write_q   = engine_q.accept_write;
  assign accept_address_q = engine_q.accept_address;
  assign accept_wdata_q   = engine_q.accept_wdata;
  assign decode_valid_q   = engine_q.decode_valid;
  assign decode_source_q  = engine_q.decode_source;
  assign decode_write_q   = engine_q.decode_write;
  assign decode_q         = engine_q.decode;
  assign wdata_q          = engine_q.wdata;
  assign read_valid_q     = engine_q.read_valid;
  assign read_source_q    = engine_q.read_source;
  assign read_error_q     = engine_q.read_error;
  assign read_port_q      = engine_q.read_port;
  assign read_group_q     = engine_q.read_group;
  assign global_rdata_q   = engine_q.global_rdata;
  assign group_rdata_q    = engine_q.group_rdata;

  always_comb begin
    if (read_error_q) final_rdata = '0;
    else if (read_port_q) final_rdata = group_rdata_q[read_group_q];
    else final_rdata = global_rdata_q;
  end

  assign done_apb = read_valid_q && (read_source_q == SOURCE_APB);
  assign done_inband = read_valid_q && (read_source_q == SOURCE_INBAND);

  // ---------------------------------------------------------------------------
  // Read values
  // ---------------------------------------------------------------------------

  // The live bit is formed from the same fields as the other status bits,
  // because the registered live vector of hmk_fault lags the mask by a cycle.
  always_comb begin
    port_words = port_count;
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_words[p][W_CTRL] = '0;
      port_words[p][W_STATUS] = {
        27'b0,
        port_restarting[p],
        port_dead[p],
        port_masked[p],
        port_up[p],
        cfg.cfg.port_enable[p] && port_up[p] && !port_masked[p] && !port_restarting[p]
      };
      port_words[p][W_REPLAY_UNKNOWN] = WORD_W'(replay_unknown[p]);
    end
  end

  always_comb begin
    global_rdata = '0;
    unique case (decode_q.target)
      REG_ID:               global_rdata = ID_VALUE;
      REG_VERSION:          global_rdata = VERSION_VALUE;
      REG_BUILD:            global_rdata = BUILD_VALUE;
      REG_IRQ_STATUS:       global_rdata = WORD_W'(irq_status_q);
      REG_IRQ_ENABLE:       global_rdata = WORD_W'(irq_enable_q);
      REG_VOTE_CORRECTED:   global_rdata = global_count[G_VOTE_CORRECTED];
      REG_INBAND_STATUS:    global_rdata = {30'b0, inband_busy, 1'b1};
      REG_INBAND_REQUESTS:  global_rdata = global_count[G_INBAND_REQUESTS];
      REG_INBAND_DISCARDS:  global_rdata = global_count[G_INBAND_DISCARDS];
      REG_PORT_ENABLE:      global_rdata = WORD_W'(cfg.cfg.port_enable);
      REG_EDGE_PORT:        global_rdata = WORD_W'(cfg.cfg.edge_port);
      REG_PACKET_TIMEOUT:   global_rdata = WORD_W'(cfg.cfg.packet_timeout);
      REG_HEARTBEAT_PERIOD: global_rdata = WORD_W'(cfg.cfg.heartbeat_period);
      REG_ESCAPE_WAIT:      global_rdata = WORD_W'(cfg.cfg.escape_wait);
      REG_COST_SHIFT:       global_rdata = WORD_W'(cfg.cfg.cost_shift);
      REG_NONMINIMAL_BIAS:  global_rdata = WORD_W'(cfg.cfg.nonminimal_bias);
      REG_SCRUB_INTERVAL:   global_rdata = WORD_W'(cfg.cfg.scrub_interval);
      REG_MAINT_WAIT:       global_rdata = WORD_W'(cfg.cfg.maint_wait);
      REG_ACTIVE_EPOCH:     global_rdata = WORD_W'(cfg.cfg.active_epoch);
      REG_VC0_HOLD:         global_rdata = WORD_W'(cfg.cfg.vc0_hold);
      REG_LINK_GROUP: begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (decode_q.index == 5'(p)) global_rdata = WORD_W'(cfg.cfg.link_group[p]);
        end
      end
      REG_TABLE_ROW: begin
        global_rdata[11:0]  = 12'(table_row_q);
        global_rdata[16]    = table_epoch_q;
        global_rdata[25:24] = table_copy_q;
      end
      REG_TABLE_ENTRY: begin
        global_rdata[31]   = table_entry_q.valid;
        global_rdata[12:8] = 5'(table_entry_q.escape_port);
        global_rdata[4:0]  = 5'(table_entry_q.vc0_port);
      end
      REG_TABLE_MINIMAL:    global_rdata = WORD_W'(table_entry_q.minimal);
      REG_TABLE_NONMINIMAL: global_rdata = WORD_W'(table_entry_q.nonminimal);
      REG_TABLE_STATUS: begin
        global_rdata[0] = table_busy;
        global_rdata[1] = table_done;
        global_rdata[2] = table_corrected;
        global_rdata[3] = table_uncorrectable;
        global_rdata[4] = table_rejected;
        global_rdata[8] = table_clone_active;
      end
      REG_TABLE_COUNTER: begin
        for (int g = 0; g < NUM_GROUPS; g++) begin
          for (int k = 0; k < TABLE_COUNTERS; k++) begin
            if (decode_q.index[3:0] == 4'(g * TABLE_COUNTERS + k)) begin
              global_rdata = table_count[g][k];
            end
          end
        end
      end
      REG_EPOCH_COUNTER: begin
        for (int e = 0; e < 2; e++) begin
          for (int k = 0; k < EPOCH_COUNTERS; k++) begin
            if (decode_q.index[2:0] == 3'(e * EPOCH_COUNTERS + k)) begin
              global_rdata = epoch_count[e][k];
            end
          end
        end
      end
      default:              ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Write strobes
  // ---------------------------------------------------------------------------

  // Reserved bits of a write are ignored
  assign unused_wdata   = ^wdata_q;

  assign write_strobe   = decode_valid_q && decode_write_q && !decode_q.error;
  assign write_register = write_strobe ? decode_q.target : REG_NONE;

  // Configuration, one field per write
  always_comb begin
    cfg_we    = 1'b0;
    cfg_wmask = '0;
    cfg_wdata = '0;
    unique case (write_register)
      REG_PORT_ENABLE: begin
        cfg_we                = 1'b1;
        cfg_wmask.port_enable = '1;
        cfg_wdata.port_enable = wdata_q[NUM_PORTS-1:0];
      end
      REG_EDGE_PORT: begin
        cfg_we              = 1'b1;
        cfg_wmask.edge_port = '1;
        cfg_wdata.edge_port = wdata_q[NUM_PORTS-1:0];
      end
      REG_PACKET_TIMEOUT: begin
        cfg_we                   = 1'b1;
        cfg_wmask.packet_timeout = '1;
        cfg_wdata.packet_timeout = wdata_q[TIMEOUT_W-1:0];
      end
      REG_HEARTBEAT_PERIOD: begin
        cfg_we                     = 1'b1;
        cfg_wmask.heartbeat_period = '1;
        cfg_wdata.heartbeat_period = wdata_q[7:0];
      end
      REG_ESCAPE_WAIT: begin
        cfg_we                = 1'b1;
        cfg_wmask.escape_wait = '1;
        cfg_wdata.escape_wait = wdata_q[TIMEOUT_W-1:0];
      end
      REG_COST_SHIFT: begin
        cfg_we               = 1'b1;
        cfg_wmask.cost_shift = '1;
        cfg_wdata.cost_shift = wdata_q[2:0];
      end
      REG_NONMINIMAL_BIAS: begin
        cfg_we                    = 1'b1;
        cfg_wmask.nonminimal_bias = '1;
        cfg_wdata.nonminimal_bias = wdata_q[COST_W-1:0];
      end
      REG_SCRUB_INTERVAL: begin
        cfg_we                   = 1'b1;
        cfg_wmask.scrub_interval = '1;
        cfg_wdata.scrub_interval = wdata_q[TIMEOUT_W-1:0];
      end
      REG_MAINT_WAIT: begin
        cfg_we               = 1'b1;
        cfg_wmask.maint_wait = '1;
        cfg_wdata.maint_wait = wdata_q[7:0];
      end
      REG_ACTIVE_EPOCH: begin
        cfg_we                 = 1'b1;
        cfg_wmask.active_epoch = 1'b1;
        cfg_wdata.active_epoch = wdata_q[0];
      end
      REG_VC0_HOLD: begin
        cfg_we             = 1'b1;
        cfg_wmask.vc0_hold = 1'b1;
        cfg_wdata.vc0_hold = wdata_q[0];
      end
      REG_LINK_GROUP: begin
        cfg_we = 1'b1;
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (decode_q.index == 5'(p)) begin
            cfg_wmask.link_group[p] = '1;
            cfg_wdata.link_group[p] = wdata_q[PORT_W-1:0];
          end
        end
      end
      default: ;
    endcase
  end

  // Counters, ports and table commands
  always_comb begin
    port_clear    = '0;
    table_clear   = '0;
    global_clear  = '0;
    port_restart  = '0;
    port_reenable = '0;
    irq_clear     = '0;
    table_start   = 1'b0;
    unique case (write_register)
      REG_VOTE_CORRECTED:  global_clear[G_VOTE_CORRECTED] = 1'b1;
      REG_INBAND_REQUESTS: global_clear[G_INBAND_REQUESTS] = 1'b1;
      REG_INBAND_DISCARDS: global_clear[G_INBAND_DISCARDS] = 1'b1;
      REG_IRQ_STATUS:      irq_clear = wdata_q[IRQ_W-1:0];
      REG_TABLE_CMD:       table_start = 1'b1;
      REG_TABLE_COUNTER: begin
        for (int g = 0; g < NUM_GROUPS; g++) begin
          for (int k = 0; k < TABLE_COUNTERS; k++) begin
            if (decode_q.index[3:0] == 4'(g * TABLE_COUNTERS + k)) table_clear[g][k] = 1'b1;
          end
        end
      end
      REG_PORT: begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (decode_q.port == 5'(p)) begin
            port_clear[p][decode_q.word] = 1'b1;
            if (decode_q.word == W_CTRL) begin
              port_restart[p]  = wdata_q[0];
              port_reenable[p] = wdata_q[1];
            end
          end
        end
      end
      default:             ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Table access registers
  // ---------------------------------------------------------------------------

  always_comb begin
    registers_d.table_row   = table_row_q;
    registers_d.table_epoch = table_epoch_q;
    registers_d.table_copy  = table_copy_q;
    registers_d.table_entry = table_entry_q;
    registers_d.irq_enable  = irq_enable_q;
    unique case (write_register)
      REG_TABLE_ROW: begin
        registers_d.table_row   = wdata_q[DEST_W-1:0];
        registers_d.table_epoch = wdata_q[16];
        registers_d.table_copy  = wdata_q[25:24];
      end
      REG_TABLE_ENTRY: begin
        registers_d.table_entry.valid       = wdata_q[31];
        registers_d.table_entry.escape_port = wdata_q[8+:PORT_W];
        registers_d.table_entry.vc0_port    = wdata_q[0+:PORT_W];
      end
      REG_TABLE_MINIMAL:    registers_d.table_entry.minimal = wdata_q[NUM_PORTS-1:0];
      REG_TABLE_NONMINIMAL: registers_d.table_entry.nonminimal = wdata_q[NUM_PORTS-1:0];
      REG_IRQ_ENABLE:       registers_d.irq_enable = wdata_q[IRQ_W-1:0];
      default:              ;
    endcase
    if (table_rdata_load) begin
      registers_d.table_entry = table_rdata;
    end
  end

  assign table_row_q   = registers_q.table_row;
  assign table_epoch_q = registers_q.table_epoch;
  assign table_copy_q  = registers_q.table_copy;
  assign table_entry_q = registers_q.table_entry;
  assign irq_enable_q  = registers_q.irq_enable;

  hmk_mgmt_table u_table (
      .clk            (clk),
      .rst_n          (rst_n),
      .access         (table_access),
      .start          (table_start),
      .command        (wdata_q[1:0]),
      .row            (table_row_q),
      .epoch          (table_epoch_q),
      .copy           (table_copy_q),
      .wdata          (table_entry_q),
      .busy           (table_busy),
      .done           (table_done),
      .corrected      (table_corrected),
      .uncorrectable  (table_uncorrectable),
      .rejected       (table_rejected),
      .clone_active   (table_clone_active),
      .rdata_load     (table_rdata_load),
      .rdata          (table_rdata),
      .finish         (table_finish),
      .clone_finish   (table_clone_finish),
      .upset_corrected(table_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------

  hmk_mgmt_counters #(
      .PORT_WORDS     (PORT_WORDS),
      .TABLE_COUNTERS (TABLE_COUNTERS),
      .GLOBAL_COUNTERS(GLOBAL_COUNTERS),
      .EPOCH_COUNTERS (EPOCH_COUNTERS)
  ) u_counters (
      .clk                (clk),
      .rst_n              (rst_n),
      .link_events        (link_events),
      .inbuf_events       (inbuf_events),
      .route_events       (route_events),
      .outq_events        (outq_events),
      .table_events       (table_events),
      .vote_corrected     (vote_corrected || upset_corrected),
      .inband_served      (inband_served),
      .inband_discarded   (inband_discarded),
      .port_clear         (port_clear),
      .table_clear        (table_clear),
      .global_clear       (global_clear),
      .port_count         (port_count),
      .table_count        (table_count),
      .global_count       (global_count),
      .epoch_count        (epoch_count),
      .cause_link_death   (cause_link_death),
      .cause_flush        (cause_flush),
      .cause_uncorrectable(cause_uncorrectable),
      .cause_truncation   (cause_truncation)
  );

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------

  always_comb begin
    irq_cause                    = '0;
    irq_cause[IRQ_LINK_DEATH]    = cause_link_death;
    irq_cause[IRQ_PORT_MASKED]   = |(port_masked & ~masked_q);
    irq_cause[IRQ_FLUSH]         = cause_flush;
    irq_cause[IRQ_UNCORRECTABLE] = cause_uncorrectable;
    irq_cause[IRQ_TRUNCATION]    = cause_truncation;
    irq_cause[IRQ_TABLE_DONE]    = table_finish;
    irq_cause[IRQ_CLONE_DONE]    = table_clone_finish;
  end

  assign registers_d.masked     = port_masked;
  assign registers_d.irq_status = (irq_status_q & ~irq_clear) | irq_cause;
  assign registers_d.irq        = |(irq_status_q & irq_enable_q);

  hmk_tmr_reg #(
      .WIDTH      ($bits(register_state_t)),
      .RESET_VALUE('0)
  ) u_registers (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (registers_d),
      .q       (registers_q),
      .mismatch(registers_mismatch)
  );

  assign masked_q = registers_q.masked;
  assign irq_status_q = registers_q.irq_status;
  assign irq_q = registers_q.irq;

  assign irq = irq_q;

  assign upset_corrected = apb_mismatch || engine_mismatch || registers_mismatch || inband_mismatch
      || table_mismatch;

  // ---------------------------------------------------------------------------
  // In-band requests
  // ---------------------------------------------------------------------------

  hmk_mgmt_inband u_inband (
      .clk            (clk),
      .rst_n          (rst_n),
      .request        (request),
      .request_credit (request_credit),
      .response       (response),
      .response_credit(response_credit),
      .access_req     (inband_req),
      .access_write   (inband_write),
      .access_address (inband_address),
      .access_wdata   (inband_wdata),
      .access_grant   (grant_inband),
      .access_done    (done_inband),
      .access_rdata   (final_rdata),
      .access_error   (read_error_q),
      .served         (inband_served),
      .discarded      (inband_discarded),
      .busy           (inband_busy),
      .upset_corrected(inband_mismatch)
  );

endmodule
