// =============================================================================
// hmk_mgmt_regs.sv
// Register read values, write strobes and interrupts
// =============================================================================

module hmk_mgmt_regs
  import hmk_pkg::*;
  import hmk_mgmt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic access_valid,
    input logic access_write,
    input decode_t access,
    input logic [WORD_W-1:0] wdata,
    output logic [WORD_W-1:0] global_rdata,
    output logic [READ_GROUPS-1:0][WORD_W-1:0] group_rdata,
    hmk_cfg_if.unit cfg,
    output logic cfg_we,
    output cfg_t cfg_wmask,
    output cfg_t cfg_wdata,
    output logic [NUM_PORTS-1:0] port_restart,
    output logic [NUM_PORTS-1:0] port_reenable,
    input logic [NUM_PORTS-1:0] port_masked,
    input logic [NUM_PORTS-1:0] port_dead,
    input logic [NUM_PORTS-1:0] port_up,
    input logic [NUM_PORTS-1:0] port_restarting,
    input logic [NUM_PORTS-1:0][SEQ_W-1:0] replay_unknown,
    input logic [NUM_PORTS-1:0][SEQ_W-1:0] rx_expected,
    input logic [NUM_PORTS-1:0] rx_kept,
    input logic [NUM_PORTS-1:0][WINDOW_GEN_W-1:0] window_generation,
    output logic [NUM_PORTS-1:0] port_resolve,
    output logic resolve_known,
    output logic [SEQ_W-1:0] resolve_expected,
    output logic [WINDOW_GEN_W-1:0] resolve_generation,
    input logic inband_busy,
    input logic [NUM_PORTS-1:0][PORT_WORDS-1:0][WORD_W-1:0] port_count,
    input logic [NUM_GROUPS-1:0][TABLE_COUNTERS-1:0][WORD_W-1:0] table_count,
    input logic [GLOBAL_COUNTERS-1:0][WORD_W-1:0] global_count,
    input logic [1:0][EPOCH_COUNTERS-1:0][WORD_W-1:0] epoch_count,
    output logic [NUM_PORTS-1:0][PORT_WORDS-1:0] port_clear,
    output logic [NUM_GROUPS-1:0][TABLE_COUNTERS-1:0] table_clear,
    output logic [GLOBAL_COUNTERS-1:0] global_clear,
    output logic table_start,
    output logic [DEST_W-1:0] table_row,
    output logic table_epoch,
    output logic [1:0] table_copy,
    output route_entry_t table_entry,
    input logic table_busy,
    input logic table_done,
    input logic table_corrected,
    input logic table_uncorrectable,
    input logic table_rejected,
    input logic table_clone_active,
    input logic table_rdata_load,
    input route_entry_t table_rdata,
    input logic table_finish,
    input logic table_clone_finish,
    input logic cause_link_death,
    input logic cause_flush,
    input logic cause_uncorrectable,
    input logic cause_truncation,
    output logic irq,
    output logic upset_corrected
);

  localparam logic [WORD_W-1:0] ID_VALUE = 32'h484D_4B52;
  localparam logic [WORD_W-1:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [WORD_W-1:0] BUILD_VALUE = {
    16'(TABLE_ROWS), 4'(NUM_GROUPS), 4'(NUM_VCS), 8'(NUM_PORTS)
  };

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

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  register_state_t                                             registers_q;
  register_state_t                                             registers_d;
  logic                                                        registers_mismatch;

  logic                                                        write_strobe;
  logic                                                        unused_wdata;
  register_e                                                   write_register;

  logic            [NUM_PORTS-1:0][PORT_WORDS-1:0][WORD_W-1:0] port_words;

  logic            [    IRQ_W-1:0]                             irq_status_q;
  logic            [    IRQ_W-1:0]                             irq_enable_q;
  logic            [    IRQ_W-1:0]                             irq_cause;
  logic            [    IRQ_W-1:0]                             irq_clear;
  logic                                                        irq_q;
  logic            [NUM_PORTS-1:0]                             masked_q;

  logic            [   DEST_W-1:0]                             table_row_q;
  logic                                                        table_epoch_q;
  logic            [          1:0]                             table_copy_q;
  route_entry_t                                                table_entry_q;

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
      port_words[p][W_REPLAY_UNKNOWN] = WORD_W'({
        window_generation[p], 3'b0, rx_kept[p], rx_expected[p], replay_unknown[p]
      });
    end
  end

  // One candidate word per group of eight ports
  always_comb begin
    for (int g = 0; g < READ_GROUPS; g++) begin
      group_rdata[g] = port_words[g*8+int'(access.port[2:0])][access.word];
    end
  end

  always_comb begin
    global_rdata = '0;
    unique case (access.target)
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
          if (access.index == 5'(p)) global_rdata = WORD_W'(cfg.cfg.link_group[p]);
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
            if (access.index[3:0] == 4'(g * TABLE_COUNTERS + k)) begin
              global_rdata = table_count[g][k];
            end
          end
        end
      end
      REG_EPOCH_COUNTER: begin
        for (int e = 0; e < 2; e++) begin
          for (int k = 0; k < EPOCH_COUNTERS; k++) begin
            if (access.index[2:0] == 3'(e * EPOCH_COUNTERS + k)) begin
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
  assign unused_wdata   = ^wdata;

  assign write_strobe   = access_valid && access_write && !access.error;
  assign write_register = write_strobe ? access.target : REG_NONE;

  // Configuration, one field per write
  always_comb begin
    cfg_we    = 1'b0;
    cfg_wmask = '0;
    cfg_wdata = '0;
    unique case (write_register)
      REG_PORT_ENABLE: begin
        cfg_we                = 1'b1;
        cfg_wmask.port_enable = '1;
        cfg_wdata.port_enable = wdata[NUM_PORTS-1:0];
      end
      REG_EDGE_PORT: begin
        cfg_we              = 1'b1;
        cfg_wmask.edge_port = '1;
        cfg_wdata.edge_port = wdata[NUM_PORTS-1:0];
      end
      REG_PACKET_TIMEOUT: begin
        cfg_we                   = 1'b1;
        cfg_wmask.packet_timeout = '1;
        cfg_wdata.packet_timeout = wdata[TIMEOUT_W-1:0];
      end
      REG_HEARTBEAT_PERIOD: begin
        cfg_we                     = 1'b1;
        cfg_wmask.heartbeat_period = '1;
        cfg_wdata.heartbeat_period = wdata[7:0];
      end
      REG_ESCAPE_WAIT: begin
        cfg_we                = 1'b1;
        cfg_wmask.escape_wait = '1;
        cfg_wdata.escape_wait = wdata[TIMEOUT_W-1:0];
      end
      REG_COST_SHIFT: begin
        cfg_we               = 1'b1;
        cfg_wmask.cost_shift = '1;
        cfg_wdata.cost_shift = wdata[2:0];
      end
      REG_NONMINIMAL_BIAS: begin
        cfg_we                    = 1'b1;
        cfg_wmask.nonminimal_bias = '1;
        cfg_wdata.nonminimal_bias = wdata[COST_W-1:0];
      end
      REG_SCRUB_INTERVAL: begin
        cfg_we                   = 1'b1;
        cfg_wmask.scrub_interval = '1;
        cfg_wdata.scrub_interval = wdata[TIMEOUT_W-1:0];
      end
      REG_MAINT_WAIT: begin
        cfg_we               = 1'b1;
        cfg_wmask.maint_wait = '1;
        cfg_wdata.maint_wait = wdata[7:0];
      end
      REG_ACTIVE_EPOCH: begin
        cfg_we                 = 1'b1;
        cfg_wmask.active_epoch = 1'b1;
        cfg_wdata.active_epoch = wdata[0];
      end
      REG_VC0_HOLD: begin
        cfg_we             = 1'b1;
        cfg_wmask.vc0_hold = 1'b1;
        cfg_wdata.vc0_hold = wdata[0];
      end
      REG_LINK_GROUP: begin
        cfg_we = 1'b1;
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (access.index == 5'(p)) begin
            cfg_wmask.link_group[p] = '1;
            cfg_wdata.link_group[p] = wdata[PORT_W-1:0];
          end
        end
      end
      default: ;
    endcase
  end

  // Window generation, known flag and expected number of a
  // LINK_REPLAY_UNKNOWN write
  assign resolve_generation = wdata[23:20];
  assign resolve_known      = wdata[16];
  assign resolve_expected   = wdata[15:8];

  // Counters, ports and table commands
  always_comb begin
    port_clear    = '0;
    table_clear   = '0;
    global_clear  = '0;
    port_restart  = '0;
    port_reenable = '0;
    port_resolve  = '0;
    irq_clear     = '0;
    table_start   = 1'b0;
    unique case (write_register)
      REG_VOTE_CORRECTED:  global_clear[G_VOTE_CORRECTED] = 1'b1;
      REG_INBAND_REQUESTS: global_clear[G_INBAND_REQUESTS] = 1'b1;
      REG_INBAND_DISCARDS: global_clear[G_INBAND_DISCARDS] = 1'b1;
      REG_IRQ_STATUS:      irq_clear = wdata[IRQ_W-1:0];
      REG_TABLE_CMD:       table_start = 1'b1;
      REG_TABLE_COUNTER: begin
        for (int g = 0; g < NUM_GROUPS; g++) begin
          for (int k = 0; k < TABLE_COUNTERS; k++) begin
            if (access.index[3:0] == 4'(g * TABLE_COUNTERS + k)) table_clear[g][k] = 1'b1;
          end
        end
      end
      REG_PORT: begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (access.port == 5'(p)) begin
            port_clear[p][access.word] = 1'b1;
            if (access.word == W_CTRL) begin
              port_restart[p]  = wdata[0];
              port_reenable[p] = wdata[1];
            end
            if (access.word == W_REPLAY_UNKNOWN) port_resolve[p] = 1'b1;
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
        registers_d.table_row   = wdata[DEST_W-1:0];
        registers_d.table_epoch = wdata[16];
        registers_d.table_copy  = wdata[25:24];
      end
      REG_TABLE_ENTRY: begin
        registers_d.table_entry.valid       = wdata[31];
        registers_d.table_entry.escape_port = wdata[8+:PORT_W];
        registers_d.table_entry.vc0_port    = wdata[0+:PORT_W];
      end
      REG_TABLE_MINIMAL:    registers_d.table_entry.minimal = wdata[NUM_PORTS-1:0];
      REG_TABLE_NONMINIMAL: registers_d.table_entry.nonminimal = wdata[NUM_PORTS-1:0];
      REG_IRQ_ENABLE:       registers_d.irq_enable = wdata[IRQ_W-1:0];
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
  assign upset_corrected = registers_mismatch;

  // ---------------------------------------------------------------------------
  // Table access outputs
  // ---------------------------------------------------------------------------

  assign table_row = table_row_q;
  assign table_epoch = table_epoch_q;
  assign table_copy = table_copy_q;
  assign table_entry = table_entry_q;

endmodule
