// =============================================================================
// hmk_mgmt_engine.sv
// APB slave and register access pipeline
// =============================================================================

module hmk_mgmt_engine
  import hmk_pkg::*;
  import hmk_mgmt_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  apb_rst_n,
    input  logic                                  psel,
    input  logic                                  penable,
    input  logic                                  pwrite,
    input  logic    [  ADDRESS_W-1:0]             paddr,
    input  logic    [     WORD_W-1:0]             pwdata,
    output logic    [     WORD_W-1:0]             prdata,
    output logic                                  pready,
    output logic                                  pslverr,
    input  logic                                  inband_req,
    input  logic                                  inband_write,
    input  logic    [  ADDRESS_W-1:0]             inband_address,
    input  logic    [     WORD_W-1:0]             inband_wdata,
    output logic                                  inband_grant,
    output logic                                  inband_done,
    output logic    [     WORD_W-1:0]             rdata,
    output logic                                  error,
    output logic                                  access_valid,
    output logic                                  access_write,
    output decode_t                               access,
    output logic    [     WORD_W-1:0]             wdata,
    input  logic    [     WORD_W-1:0]             global_rdata,
    input  logic    [READ_GROUPS-1:0][WORD_W-1:0] group_rdata,
    output logic                                  upset_corrected
);

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------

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
    logic [ADDRESS_W-1:0]               accept_address;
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

  function automatic decode_t decode(input logic [ADDRESS_W-1:0] address, input logic write);
    decode_t result;
    logic    read_only;
    result.target = REG_NONE;
    result.index  = address[6:2];
    result.port   = address[11:7];
    result.word   = address[6:2];
    result.error  = 1'b0;

    if (address[1:0] == 2'b00 && address[15:12] == 4'h1) begin
      if (32'(address[11:7]) < NUM_PORTS) begin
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
      REG_PORT: read_only = (result.word == W_STATUS);
      default:  read_only = 1'b0;
    endcase

    result.error = (result.target == REG_NONE) || (write && read_only);
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  apb_state_t                                   apb_q;
  apb_state_t                                   apb_d;
  engine_state_t                                engine_q;
  engine_state_t                                engine_d;
  logic                                         apb_mismatch;
  logic                                         engine_mismatch;

  logic                                         apb_request;
  logic                                         engine_free;
  logic                                         grant_apb;
  logic                                         grant_inband;

  logic                                         inband_older_q;
  logic                                         accept_valid_q;
  source_e                                      accept_source_q;
  logic                                         accept_write_q;
  logic          [   ADDRESS_W-1:0]             accept_address_q;
  logic          [      WORD_W-1:0]             accept_wdata_q;
  logic                                         decode_valid_q;
  source_e                                      decode_source_q;
  logic                                         decode_write_q;
  decode_t                                      decode_q;
  logic          [      WORD_W-1:0]             wdata_q;
  logic                                         read_valid_q;
  source_e                                      read_source_q;
  logic                                         read_error_q;
  logic                                         read_port_q;
  logic          [READ_GROUP_W-1:0]             read_group_q;
  logic          [      WORD_W-1:0]             global_rdata_q;
  logic          [ READ_GROUPS-1:0][WORD_W-1:0] group_rdata_q;
  logic          [      WORD_W-1:0]             final_rdata;
  logic                                         done_apb;

  // ---------------------------------------------------------------------------
  // APB slave
  // ---------------------------------------------------------------------------

  // The access phase is taken as the request. The core reset also clears
  // this state, so an access caught by it is served again afterwards.
  assign apb_request = psel && penable && !apb_q.issued && !apb_q.ready && apb_rst_n;

  always_comb begin
    apb_d       = apb_q;
    apb_d.ready = 1'b0;
    if (grant_apb) begin
      apb_d.issued = 1'b1;
    end
    if (done_apb && apb_q.issued) begin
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

  assign pready = apb_q.ready && rst_n && apb_rst_n;
  assign pslverr = apb_q.error;
  assign prdata = apb_q.rdata;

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
  // Accept, decode, execute and read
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
      engine_d.group_rdata  = group_rdata;
    end
  end

  // Address, data and decode are voted with the valid bits, because a flip
  // in any of them would write the wrong register.
  hmk_tmr_reg #(
      .WIDTH      ($bits(engine_state_t)),
      .RESET_VALUE('0)
  ) u_pipeline (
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

  assign done_apb        = read_valid_q && (read_source_q == SOURCE_APB);

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign inband_grant    = grant_inband;
  assign inband_done     = read_valid_q && (read_source_q == SOURCE_INBAND);
  assign rdata           = final_rdata;
  assign error           = read_error_q;
  assign access_valid    = decode_valid_q;
  assign access_write    = decode_write_q;
  assign access          = decode_q;
  assign wdata           = wdata_q;
  assign upset_corrected = apb_mismatch || engine_mismatch;

endmodule
